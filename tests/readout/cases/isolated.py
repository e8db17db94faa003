"""Case isolated: lone triggers, one window each, at several PRE and POST settings (each taken at
a flush), with enough history before each trigger; out_ready high."""

NAME = "isolated"
SEED = 2001
MAX_CYCLES = 6000


def settings_list(params):
    return [(0, 0), (1, 0), (0, 1), (params.pre_max // 2, params.post_max // 4),
            (params.pre_max, params.post_max), (params.pre_max, 0), (0, params.post_max)]


def build(rec, params):
    rec.reset(3)
    rec.idle(4)
    for pre, post in settings_list(params):
        rec.settings(pre, post)
        rec.flush()
        rec.samples(pre + 5)
        rec.samples(post + 6, trig=[0])
        rec.drain()


def check(rec, params, summary, record):
    del rec, record
    want = len(settings_list(params))
    if summary["read"] != want or summary["short"] or summary["truncated"] or summary["dropped"]:
        raise ValueError(f"expected {want} whole lone windows: {summary}")
