"""Case settings: settings out of range, clamped at capture with config_error: D 0 (gives 1) and
W 0 (gives 1) at reset release; D = DELAY_MAX + 1 and W = WINDOW_MAX + 1; D and W at the pins'
all ones; no error at D = DELAY_MAX, W = WINDOW_MAX and at the legal extremes: f = 0 (a unipolar
pulse is missed, a bipolar one is timed at the zero crossing of its delayed signal), thr at
-2^(DATA_W-1) (never re-armable, never arms), thr at 2^(DATA_W-1) - 1 (arms only at full scale),
hyst at all ones (L below every x'); pins changed between captures have no effect. A probe after
each capture: a CR-RC^4 pulse and a step held for DELAY_MAX + 4 samples."""

NAME = "settings"
SEED = 3013
MAX_CYCLES = 3000


def probe(rec, params):
    rec.samples([0] * 4)
    rec.crrc(0.6 * params.data_max, float(rec.rng.random()))
    rec.samples([0] * 4 + [rec.level(1000)] * (params.delay_max + 4) + [0] * 8)
    rec.cycle(in_valid=0, status_clear=1)


def build(rec, params):
    delay_top = (1 << params.delay_pin_w) - 1
    window_top = (1 << params.window_pin_w) - 1
    low, high = params.data_min, params.data_max
    rec.start(**rec.named(cfd_delay=0, cross_window=0))
    probe(rec, params)
    rec.settings(cfd_delay=params.delay_max, cross_window=params.window_max)   # no capture
    probe(rec, params)
    captures = [
        {"cfd_delay": params.delay_max + 1, "cross_window": params.window_max + 1},
        {"cfd_delay": delay_top, "cross_window": window_top},
        {"cfd_delay": params.delay_max, "cross_window": params.window_max},
        {"cfd_delay": 2, "cfd_fraction": 0, "cross_window": 8},
        {"cfd_delay": 3, "cfd_fraction": params.fraction_one // 2, "arm_threshold": low},
        {"arm_threshold": high, "arm_hysteresis": 0},
        {"arm_threshold": high, "arm_hysteresis": (1 << params.data_w) - 1},
        {"arm_threshold": rec.level(400), "arm_hysteresis": (1 << params.data_w) - 1},
        {"cfd_negative": 1, "arm_threshold": high, "arm_hysteresis": 0},
        rec.named(),
    ]
    for settings in captures:
        rec.capture(**settings)
        probe(rec, params)
        if settings.get("cfd_fraction") == 0:
            bipolar = [0, -500, -1000, -500, 500, 1000, 500, 0, 0, 0]
            rec.samples([rec.level(value) for value in bipolar] + [0] * 8)
        if settings.get("arm_threshold") == high and not settings.get("arm_hysteresis"):
            rec.samples([0] * 4 + [high] * 6 + [0] * 6)
            rec.samples([0] * 4 + [low] * 6 + [0] * 6)


def check(rec, params, summary, record):
    del rec, params
    if summary["config_error_rises"] != 3:
        raise ValueError(f"config_error should rise three times: {summary}")
    bipolar = [crossing for crossing in record["crossings"] if crossing["ref_fraction"] == 0.5
               and crossing["a"] > 0 and crossing["x"] > 0 and crossing["x_prev"] > 0]
    if not bipolar or not summary["misses"]:
        raise ValueError(f"f = 0: a missed unipolar pulse and a timed bipolar one expected: "
                         f"{summary}")
