"""Case random: random operation on a fixed seed: settings (now and then out of range) taken at
flushes, CR-RC^4 pulses of random amplitude (log-uniform, some clipped), phase, length and
polarity (a tenth against the captured polarity) with a little noise, random in_valid density,
hand-made close crossings, and flush, reset, time_clear and status_clear pulses (twice the
random driver's base rate)."""

NAME = "random"
SEED = 3015
MAX_CYCLES = 4200


def build(rec, params):
    del params
    rec.random_session(4000, control=2.0)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["crossings"] < 40 or summary["events"] < 30:
        raise ValueError(f"too few crossings: {summary}")
