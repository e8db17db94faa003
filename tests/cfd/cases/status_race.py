"""Case status_race: status_clear racing each flag and the counter. Misses on demand with D 1,
f = 0 and W 1 (c(n) <= 0 at once, so the first sample after arming ends the window): a clear two
clocks before, one before, with, one after and two after the missed sample's pins (with it the
flag stays set and the counter reads 1); a clear with a flush that clamps (config_error stays
set), one and two clocks after a clamping capture's pins; missed_count saturated at the reduced
MISSED_W, then cleared with a miss; random clears against a stream of misses."""

NAME = "status_race"
SEED = 3014
MAX_CYCLES = 1400


def miss(rec, clear_at=None):
    """One missed pulse: 0, arming sample, missed sample (offset 2), 0, 0; a clear at
    clear_at."""
    high = rec.level(1000)
    for offset, value in enumerate((0, high, high, 0, 0)):
        rec.sample(value, status_clear=int(offset == clear_at))


def build(rec, params):
    rng = rec.rng
    rec.start(**rec.hand(cfd_fraction=0, cross_window=1))
    rec.samples([0] * 4)
    for clear_at in (None, 0, 1, 2, 3, 4, None):
        miss(rec, clear_at)
        rec.samples([0] * 3)
    # A clamping capture (W = 0) with a clear in its own clock, and 1 .. 3 clocks after it.
    for delay in (0, 1, 2, 3):
        rec.flush(status_clear=int(delay == 0), cross_window=0)
        if delay:
            rec.idle(delay - 1, cross_window=0)
            rec.cycle(in_valid=0, status_clear=1, cross_window=0)
        rec.idle(4, cross_window=0)
        rec.cycle(in_valid=0, status_clear=1, cross_window=0)
        rec.idle(3, cross_window=0)
    rec.capture(cross_window=1)
    rec.cycle(in_valid=0, status_clear=1)
    rec.samples([0] * 2)
    for _ in range(params.missed_max + 3 if params.missed_w <= 6 else 20):
        miss(rec)
    miss(rec, 2)
    for _ in range(40):
        miss(rec, int(rng.integers(0, 8)) if rng.random() < 0.5 else None)


def check(rec, params, summary, record):
    del rec, record
    if summary["misses"] < 60 or summary["config_error_rises"] != 4:
        raise ValueError(f"misses and clamps against clears expected: {summary}")
    if params.missed_w <= 6 and summary["missed_count_max"] != params.missed_max:
        raise ValueError(f"missed_count should saturate: {summary}")
