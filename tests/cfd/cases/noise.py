"""Case noise: noise only, below the threshold: Gaussian noise of 3 LSB rms (1 LSB below 12 bits)
on a small baseline, in_valid mostly high, both polarities, thr 400 and hyst 200 (levels): the
block never arms and every output stays 0."""

NAME = "noise"
SEED = 3008
MAX_CYCLES = 2400


def build(rec, params):
    rng = rec.rng
    sigma = 3.0 if params.data_w >= 12 else 1.0
    settings = rec.named(arm_threshold=rec.level(400), arm_hysteresis=rec.level(200))
    rec.start(**settings)
    for negative in (0, 1):
        if negative:
            rec.capture(cfd_negative=1)
        baseline = rec.level(20) * (-1 if negative else 1)
        values = [baseline + int(round(rng.normal(0.0, sigma))) for _ in range(1000)]
        rec.samples(values, valid=0.95)


def check(rec, params, summary, record):
    del params, record
    if summary["arms"] or summary["trigs"] or summary["events"] or summary["misses"]:
        raise ValueError(f"noise armed the block: {summary}")
    if any(any(out.values()) for _, out, _ in rec.rows):
        raise ValueError("an output moved on noise")
