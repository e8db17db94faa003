"""Case valid_gaps: CR-RC^4 pulses with random in_valid patterns (density 0.9, 0.6 and 0.3), so
gaps fall between n-1 and n (time_gap); long gaps while armed (state, window count and c(n-1)
hold: D 1, 0 and P, 40 empty clocks, then the crossing sample); gaps while armed that span more
clocks than the window but not more samples (the crossing on the W-th sample); a stream
decimated by 2 (every time_gap high); stray in_data in every empty clock."""

NAME = "valid_gaps"
SEED = 3009
MAX_CYCLES = 4000


def build(rec, params):
    rng = rec.rng
    rec.start(**rec.named())
    rec.samples([0] * 4)
    for density in (0.9, 0.6, 0.3):
        for _ in range(8):
            amplitude = float(rng.uniform(0.05, 0.9)) * params.data_max
            rec.crrc(amplitude, float(rng.random()), valid=density)
    high = rec.level(1000)
    rec.capture(**rec.hand(cross_window=3))
    rec.samples([0] * 4)
    for gap in (40, 7):
        rec.samples([0, high])
        rec.idle(gap)
        rec.samples([high // 10, 0, 0])
    # Armed, then gaps between every sample: the window counts samples, not clocks. With f at
    # all ones a slow rise keeps c positive; the drop on the W-th sample is the crossing.
    threshold = rec.static["arm_threshold"]
    rise = max(8, threshold // 8)
    rec.capture(**rec.hand(cross_window=3, cfd_fraction=params.fraction_one - 1))
    rec.samples([0] * 4 + [threshold])
    for value in (threshold + rise, threshold + 2 * rise, 0):
        rec.idle(5)
        rec.sample(value)
    rec.samples([0] * 4)
    rec.capture(**rec.named())
    rec.samples([0] * 4)
    for _ in range(6):
        amplitude = float(rng.uniform(0.05, 0.9)) * params.data_max
        rec.crrc(amplitude, float(rng.random()), length=40, decimate=2)
    rec.samples([0] * 16)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["crossings_gap"] < 10 or summary["events"] != summary["crossings"]:
        raise ValueError(f"crossings across gaps expected: {summary}")
