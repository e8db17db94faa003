"""Case reset_mid: resets mid-stream: with the window full, samples in the line and both sticky
flags set (everything cleared at once, the settings captured again from the pins of r+1), while
filling, a one-clock reset, a reset during a hold, a flush on the pins of r+1 (one capture, that
sample discarded), a reset with flush high throughout."""

NAME = "reset_mid"
SEED = 3112
MAX_CYCLES = 3000


def build(rec, params):
    p = params
    a = p.avg_log2_max
    n = min(2, a)
    gmax = p.pre_guard_max
    level = rec.level(0.07)

    def stream(length, trig=()):
        values = [level + int(v) for v in rec.rng.integers(-9, 10, length)]
        return rec.play(values, trig=trig)

    base = {"avg_log2": n, "gate_threshold": p.threshold_max, "gate_hold": 3, "pre_guard": gmax}
    rec.start(**dict(base, gate_hold=p.hold_max + 1))          # a clamp: config_error
    stream((1 << n) + 4)
    rec.play([p.data_min] * ((1 << n) + 2) + [p.data_max])     # a saturation: sat_sticky
    stream(gmax + 3)
    rec.settings(**dict(base, avg_log2=min(3, a)))
    rec.reset(3, in_valid=1, in_data=level)
    rec.idle(2)
    stream((1 << min(3, a)) + gmax + 8)
    # Filling, then a one-clock reset.
    stream(2)
    rec.reset(1)
    rec.idle(2)
    stream((1 << n) + 6)
    # In a hold.
    stream(8, trig=[2])
    rec.reset(2)
    rec.idle(2)
    stream(10)
    # A flush on the pins of r+1.
    rec.reset(2)
    rec.idle(2)
    rec.flush(in_valid=1, in_data=level)
    stream((1 << n) + 6)
    # Flush high through a reset and its release.
    rec.reset(2, flush=1)
    rec.idle(3, flush=1, in_valid=1, in_data=level)
    stream((1 << n) + gmax + 6)
    rec.idle(gmax + 4)


def check(rec, params, summary, record):
    del params, record
    if summary["cut"] < 6 or summary["in_reset"] < 3 or summary["clamps"] < 1:
        raise ValueError(f"samples cut by resets expected: {summary}")
    outs = [out for _, out, _ in rec.rows]
    lines = [line for line, _, _ in rec.rows]
    if not any(out["sat_sticky"] and out["config_error"] for out in outs):
        raise ValueError("both flags should be set before the first reset")
    for line, out in zip(lines, outs):
        if not line["rst_n"] and any(out.values()):
            raise ValueError("an output is not 0 in reset")
