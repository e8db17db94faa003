"""Case status_race: status_clear racing each sticky flag: a clear on the pins two clocks before,
one before, in the clock that lands the set (the set wins), one after and two after a saturation
of either sign, and the same around a clamping capture (a clear with the flush itself); then
random clears against a stream of saturations."""

NAME = "status_race"
SEED = 3114
MAX_CYCLES = 1500


def build(rec, params):
    p = params
    low, high = p.data_min, p.data_max
    base = {"avg_log2": 0, "gate_threshold": p.threshold_max, "gate_hold": 0, "pre_guard": 0}
    rec.start(**base)
    rec.play([0, 0, 0, 0])
    # With N = 0 and G = 0 the output of sample u is x(u) - x(u - 1) in cycle u + 3; a clear on
    # the pins in cycle c lands at edge c + 2: the race is a clear in u + 1.
    for offset in (-2, -1, 0, 1, 2, None):
        for sign in (1, -1):
            values = [0, -sign, high if sign > 0 else low,
                      high // 2 if sign > 0 else low // 2, 0, 0, 0, 0, 0]
            clear_index = None if offset is None else 3 + offset
            for index, value in enumerate(values):
                rec.cycle(in_valid=1, in_data=value, status_clear=int(index == clear_index))
            rec.cycle(status_clear=1)
            rec.idle(3)
    # Around a clamping capture: clears from two before to two after the flush's pins.
    for offset in (-2, -1, 0, 1, 2):
        rec.idle(3)
        flush_at = rec.now + 2
        while rec.now < flush_at + 6:
            clear = int(rec.now == flush_at + offset)
            if rec.now == flush_at:
                rec.settings(pre_guard=p.pre_guard_max + 1)
                rec.flush(status_clear=clear)
                rec.settings(**base)
            else:
                rec.cycle(status_clear=clear)
        rec.capture(**base)
        rec.cycle(status_clear=1)
    rec.play([0, 0, 0])
    # Random clears against saturations.
    for _ in range(60):
        value = int(rec.rng.choice([low, high, 0, 1, -1]))
        rec.cycle(in_valid=1, in_data=value, status_clear=int(rec.rng.random() < 0.3))
    rec.idle(4)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["sat_high"] < 6 or summary["sat_low"] < 6 or summary["clamps"] != 5:
        raise ValueError(f"saturations and clamps expected: {summary}")
