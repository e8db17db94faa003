"""Case walk_positive: the walk measurement, positive pulses. CR-RC^4 pulses, peaking time 8
samples, 9 amplitudes from 1600 to 32000 (1:20, log-spaced, scaled by 2^(DATA_W-16)), the same 64
random sub-sample phases at every amplitude, 48 samples apart, with the named settings (D 3,
f 0.5, thr 400, hyst 200, W 16; thr and hyst scaled, W at most WINDOW_MAX). Each pulse's true
start goes to the .ref file; the walk target applies at the default parameters."""

NAME = "walk_positive"
SEED = 3002
MAX_CYCLES = 28000


def build(rec, params):
    del params
    rec.walk_train(negative=False)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["walk_pulses"] != 576 or summary["events"] != 576 or summary["misses"]:
        raise ValueError(f"every walk pulse should give one event: {summary}")
