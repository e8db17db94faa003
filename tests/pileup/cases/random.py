"""Case random: random operation on a fixed seed: settings in and out of range taken at
flushes, trigger densities from 0.01 to every clock, veto pulses of 1 .. 15 clocks, and flush,
reset, counters_clear, status_clear and time_clear pulses (one and a half times the random
driver's base rate)."""

NAME = "random"
SEED = 4019
MAX_CYCLES = 4600


def build(rec, params):
    del params
    rec.random_session(4000, control=1.5)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["decided"] < 100 or not summary["dropped_flush"] or not summary["dropped_reset"] \
            or not summary["vetoed"]:
        raise ValueError(f"decisions, drops by flush and reset and vetoes expected: {summary}")
