"""Case window: the window's edges. W 1 with D 1: a crossing on the first sample after arming and
a miss on it; W = D = 3 with a step: the crossing on the third sample, the W-th and last tested;
W 2: the same step missed; W = WINDOW_MAX with D 2 and f at all ones on a ramp that keeps c
positive: a drop on the W-th sample is a crossing, a drop after it comes too late (missed);
D = DELAY_MAX with a step (the crossing D samples after it), both polarities."""

NAME = "window"
SEED = 3006
MAX_CYCLES = 1600


def ramp(rec, params, drop_at):
    """Arms at thr, rises by `slope` so that c stays positive, drops to 0 at sample `drop_at`
    after the arming sample."""
    threshold = rec.static["arm_threshold"]
    slope = (params.data_max - threshold) // (params.window_max + 1)
    rec.samples([0] * 4)
    rec.samples([threshold + slope * index for index in range(drop_at)] + [0] * 4)


def build(rec, params):
    high = rec.level(1000)
    rec.start(**rec.hand(cross_window=1))
    rec.samples([0] * 4)
    for _ in range(2):
        rec.samples([0, high, high // 10, 0, 0])
        threshold = rec.static["arm_threshold"]
        rec.samples([0, threshold, min(2 * threshold + 10, params.data_max), 0, 0])
    rec.capture(cfd_delay=3, cross_window=3)
    rec.samples([0] * 4)
    rec.samples([high] * 6 + [0] * 4)
    rec.capture(cross_window=2)
    rec.samples([0] * 4)
    rec.samples([high] * 6 + [0] * 4)
    rec.capture(cfd_delay=2, cfd_fraction=params.fraction_one - 1,
                cross_window=params.window_max)
    ramp(rec, params, params.window_max)
    ramp(rec, params, params.window_max + 1)
    for negative in (0, 1):
        rec.capture(cfd_delay=params.delay_max, cfd_fraction=params.fraction_one // 2,
                    cfd_negative=negative, cross_window=params.window_max)
        sign = -1 if negative else 1
        rec.samples([0] * 4)
        rec.samples([sign * high] * (params.delay_max + 4) + [0] * (params.delay_max + 4))


def check(rec, params, summary, record):
    del rec
    # Crossing positions relative to the arming sample, in samples.
    arms = record["arms"]
    judged = record["judged"]
    position = {cycle: index for index, cycle in enumerate(judged)}
    offsets = []
    for crossing in record["crossings"]:
        arm = max(cycle for cycle in arms if cycle < crossing["pin_cycle"])
        offsets.append(position[crossing["pin_cycle"]] - position[arm])
    want = [1, 1, 3, params.window_max, params.delay_max, params.delay_max]
    if offsets != want or summary["misses"] != 4:
        raise ValueError(f"crossings at {offsets} after arming, expected {want}: {summary}")
