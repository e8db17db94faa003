"""Case close_crossings: crossings as close as the arming rules allow, every third sample, from a
hand-made input with D 1, f 0.5, thr 400, hyst 200 (levels scaled to DATA_W), in_valid high
throughout: the specification's 0, 1000, 100 repeated, then random triples (a sample below L,
an arming sample, a crossing sample with c(n) <= 0, some exactly 0). The divider takes a
division every third clock, up to ceil((FINE_W + 1) / 3) in flight; every crossing gives its
cfd_trig and its time event."""

NAME = "close_crossings"
SEED = 3003
MAX_CYCLES = 1400


def build(rec, params):
    rng = rec.rng
    settings = rec.hand()
    rec.start(**settings)
    rec.samples([0] * 4)
    for _ in range(40):
        rec.samples([0, rec.level(1000), rec.level(100)])
    level = settings["arm_threshold"] - settings["arm_hysteresis"]
    for _ in range(360):
        low = int(rng.integers(-rec.level(500), level))
        if rng.random() < 0.15:
            # c(n) = k x(n) - 2^FW x(n-1) = 0 exactly with f = 0.5.
            peak = int(rng.integers(settings["arm_threshold"], params.data_max // 2 + 1))
            last = 2 * peak
        else:
            peak = int(rng.integers(settings["arm_threshold"], params.data_max + 1))
            last = int(rng.integers(params.data_min, min(2 * peak, params.data_max) + 1))
        rec.samples([low, peak, last])
    rec.samples([0] * 20)


def check(rec, params, summary, record):
    del rec, params, record
    if (summary["closest"] != 3 or summary["crossings"] != 400 or summary["events"] != 400
            or summary["misses"] or not summary["crossings_zero"]):
        raise ValueError(f"a crossing every third sample expected: {summary}")
