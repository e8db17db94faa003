"""Case flush_mid: flushes mid-stream: with the window full and samples in the line (they are
dropped, the window restarts, a new N is captured), while the window is filling, in a hold (the
hold is cleared), with a trigger and a sample in the flush clock (discarded), held high for four
clocks with samples, triggers and settings changing on the pins (the last clock's are captured),
with status_clear, and with nothing in flight."""

NAME = "flush_mid"
SEED = 3111
MAX_CYCLES = 3000


def build(rec, params):
    p = params
    a = p.avg_log2_max
    gmax = p.pre_guard_max
    level = rec.level(-0.05)

    def stream(length, trig=(), valid=1.0):
        values = [level + int(v) for v in rec.rng.integers(-9, 10, length)]
        return rec.play(values, trig=trig, valid=valid)

    base = {"avg_log2": min(3, a), "gate_threshold": p.threshold_max, "gate_hold": 4,
            "pre_guard": gmax}
    rec.start(**base)
    # Window full, the line full: flush with a new N and G.
    stream((1 << min(3, a)) + gmax + 10)
    rec.capture(**dict(base, avg_log2=min(2, a), pre_guard=1))
    stream(12)
    # Filling: the window restarts again.
    rec.capture(**base)
    stream((1 << min(3, a)) // 2)
    rec.flush(in_valid=1, in_data=level, in_trig=1)
    stream((1 << min(3, a)) + gmax + 6)
    # In a hold: the trigger two samples back, then the flush; the samples after are admitted.
    stream(6, trig=[3])
    rec.capture(**dict(base, gate_hold=p.hold_max))
    stream((1 << min(3, a)) + 4)
    # Held high four clocks, samples, triggers and settings changing; the last is captured.
    stream(gmax + 4)
    rec.cycle(status_clear=1)
    for clock in range(4):
        rec.settings(pre_guard=clock % (gmax + 1), gate_hold=clock + 1,
                     avg_log2=min(clock, a))
        rec.cycle(flush=1, in_valid=int(clock != 2), in_trig=int(clock % 2), in_data=level)
    rec.notes["held_flush_last"] = rec.working
    stream((1 << min(3, a)) + 12, trig=[5])
    # A flush with status_clear and one with nothing in flight.
    rec.settings(**base)
    rec.flush(status_clear=1)
    stream((1 << min(3, a)) + 4)
    rec.idle(gmax + 5)
    rec.flush()
    stream((1 << min(3, a)) + 4, valid=0.7)
    rec.idle(gmax + 4)


def check(rec, params, summary, record):
    del params
    last = rec.notes["held_flush_last"]
    held = [s for s in record["segments"] if s["values"] == last and s["flush"]]
    if not held or summary["dropped"] < 10 or summary["discarded"] < 3:
        raise ValueError(f"held flush capture and drops expected: {summary}")
