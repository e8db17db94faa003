"""Case reset_pulse: reset pulses that start and end between two rising edges of clk (rst_n high
at every rising edge), amid a stream: with the window full, a trigger's hold running, samples
in the guard line and both sticky flags set (everything cleared at once, the settings captured
again from the pins of the second cycle after the pulse), and with samples on the pins in the
pulse's cycle and the one after it (never registered). The window fills again after each pulse
and triggered pulses follow."""

NAME = "reset_pulse"
SEED = 3117
MAX_CYCLES = 3000


def build(rec, params):
    p = params
    n = min(3, p.avg_log2_max)
    gmax = p.pre_guard_max
    guard = min(2, gmax)
    hold = min(20, p.hold_max)
    level = rec.level(0.07)

    def stream(length, trig=()):
        values = [level + int(v) for v in rec.rng.integers(-9, 10, length)]
        return rec.play(values, trig=trig)

    def pulse():
        block = rec.block
        if not (block.window.full and block.gate.hold):
            raise ValueError("no full window or no hold running in the reset pulse's cycle")
        rec.reset_pulse(in_valid=1, in_data=level)
        rec.play([level])               # the release clock: not registered

    base = {"avg_log2": n, "gate_threshold": p.threshold_max, "gate_hold": hold,
            "pre_guard": guard}
    rec.start(**dict(base, pre_guard=gmax + 1))             # a clamp: config_error
    stream((1 << n) + 4)
    rec.play([p.data_min] * ((1 << n) + 2) + [p.data_max])  # a saturation: sat_sticky
    stream((1 << n) + gmax + 4)
    rec.settings(**base)
    # A pulse in a hold, the window full, the flags set.
    stream(6, trig=[2])
    pulse()
    for distance in (1, 4, guard + 3):
        stream((1 << n) + guard + 8)
        stream(distance + 2, trig=[1])
        pulse()
    stream((1 << n) + guard + 8)
    stream(hold + 12, trig=[3])
    stream(20)
    rec.idle(gmax + 4)


def check(rec, params, summary, record):
    del params, record
    outs = [out for _, out, _ in rec.rows]
    if summary["cut"] < 8 or summary["in_reset"] < 8 or summary["clamps"] != 1 \
            or summary["held"] < 10 or summary["restored"] < 40:
        raise ValueError(f"samples cut by reset pulses and restored outputs expected: {summary}")
    if not any(out["sat_sticky"] and out["config_error"] for out in outs) \
            or outs[-1]["config_error"] or outs[-1]["sat_sticky"]:
        raise ValueError("both flags set before the first pulse and cleared by it expected")
