"""Case full_scale: CR-RC^4 pulses at full scale and beyond (clipped at both ends of DATA_W),
both polarities, with the named settings; negative pulses clipped at -2^(DATA_W-1), where the
saturating negation gives x' = 2^(DATA_W-1) - 1; c at its extremes with D 1 and f at all ones:
-2^(DATA_W-1), 2^(DATA_W-1) - 1, -2^(DATA_W-1) gives a = the largest c and c(n) = the smallest,
the largest divisor; the same with cfd_negative high on the mirrored input."""

NAME = "full_scale"
SEED = 3007
MAX_CYCLES = 1200

SCALES = (0.9, 1.0, 1.05, 1.5, 3.0, 8.0)


def build(rec, params):
    rng = rec.rng
    rec.start(**rec.named())
    rec.samples([0] * 4)
    for scale in SCALES:
        rec.crrc(scale * params.data_max, float(rng.random()))
    rec.capture(cfd_negative=1)
    rec.samples([0] * 4)
    for scale in SCALES:
        rec.crrc(scale * params.data_max, float(rng.random()), negative=True)
    low, high = params.data_min, params.data_max
    rec.capture(cfd_delay=1, cfd_fraction=params.fraction_one - 1, cfd_negative=0,
                arm_threshold=rec.level(100), arm_hysteresis=0, cross_window=2)
    for _ in range(4):
        rec.samples([low, high, low, low, low])
    rec.capture(cfd_negative=1)
    for _ in range(4):
        rec.samples([high, low, high, high, high])
    rec.samples([0] * 16)


def check(rec, params, summary, record):
    del rec, summary
    extremes = [crossing for crossing in record["crossings"]
                if (crossing["a"], crossing["c"]) == (params.c_max, params.c_min)]
    if len(extremes) != 4:
        raise ValueError(f"{len(extremes)} crossings with a = c_max, c(n) = c_min")
    if len([crossing for crossing in record["crossings"]]) < 2 * len(SCALES) + 8:
        raise ValueError("a full-scale pulse gave no crossing")
