"""Case latency: lone triggers with the buffer empty and out_ready high, in_valid high from the
trigger on, at POST 0, 1, 2, a middle value and POST_MAX (PRE varied with it): the header is on
the pins POST + 4 clocks after the trigger's sample."""

NAME = "latency"
SEED = 2019
MAX_CYCLES = 6000


def posts(params):
    return [0, 1, 2, params.post_max // 2, params.post_max]


def build(rec, params):
    rec.reset(3)
    for index, post in enumerate(posts(params)):
        pre = [0, params.pre_max, 1, params.pre_max // 2, 3][index] if params.pre_max >= 3 else 0
        rec.settings(pre, post)
        rec.flush()
        rec.samples(pre + 3)
        rec.samples(post + 3, trig=[0])
        rec.drain()


def check(rec, params, summary, record):
    del rec
    if summary.get("latency_events") != len(posts(params)) or \
            summary["latency_minus_post"] != "4..4":
        raise ValueError(f"latency: {summary}")
