"""Case zero_crossing: c(n) exactly zero at the crossing, so time_coarse names n and time_fine is
0: D 1, f 0.5 with 0, P, 2P (P = 1000 at 16 bits), alone, after a gap between n-1 and n
(time_gap high), with negative polarity; f 0.25 and D 2 with x(n) = 4 x(n-2); and crossings
with c(n) < 0 across gaps of several lengths next to them."""

NAME = "zero_crossing"
SEED = 3004
MAX_CYCLES = 600


def build(rec, params):
    peak = min(1000, params.data_max // 2)
    rec.start(**rec.hand(cross_window=4))
    rec.samples([0] * 4)
    for _ in range(3):
        rec.samples([0, peak, 2 * peak] + [0] * 6)
    for gap in (1, 2, 5):
        rec.samples([0, peak])
        rec.idle(gap)
        rec.samples([2 * peak] + [0] * 4)
        rec.samples([0, peak])
        rec.idle(gap)
        rec.samples([peak // 10] + [0] * 4)
    rec.capture(cfd_negative=1)
    rec.samples([0] * 3)
    for _ in range(2):
        rec.samples([0, -peak, -2 * peak] + [0] * 6)
    quarter = min(rec.level(250), params.data_max // 4)
    rec.capture(cfd_negative=0, cfd_delay=2, cfd_fraction=params.fraction_one // 4,
                arm_threshold=rec.level(100), arm_hysteresis=rec.level(50))
    rec.samples([0] * 4)
    for _ in range(3):
        rec.samples([0, quarter, quarter, 4 * quarter] + [0] * 8)
    rec.samples([0] * 16)


def check(rec, params, summary, record):
    del rec, params
    zero = [crossing for crossing in record["crossings"] if crossing["c"] == 0]
    if len(zero) != 11 or sum(crossing["gap"] for crossing in zero) != 3:
        raise ValueError(f"c(n) = 0 crossings: {len(zero)}, {summary}")
    if any(crossing["fine"] or crossing["named"] != 1 for crossing in zero):
        raise ValueError("a c(n) = 0 crossing not carried to sample n")
