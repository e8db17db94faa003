"""Case ready_toggle: out_ready toggling every clock, in both phases, with events back to back
(even and odd starts and lengths), so the issue rule alternates between allowed and not."""

NAME = "ready_toggle"
SEED = 2006
MAX_CYCLES = 6000


def build(rec, params):
    post = max(3, params.post_max // 8)
    rec.reset(3)
    for phase in (0, 1):
        for pre, extra in ((0, 0), (1, 0), (2, 1), (3, 2)):
            window_post = post + extra
            rec.settings(min(pre, params.pre_max), window_post)
            rec.drain(keep_ready=True)
            rec.flush()
            rec.ready = lambda cycle, phase=phase: (cycle + phase) % 2
            rec.samples(pre + 2 + phase)
            # A lone window, then a retriggered one starting right after it.
            rec.samples(3 * window_post + 8, trig=[0, window_post + 1, window_post + 3])
    rec.drain(keep_ready=True)


def check(rec, params, summary, record):
    del rec, params
    starts = {event.start % 2 for event in record["read_events"]}
    lengths = {event.length % 2 for event in record["read_events"]}
    if starts != {0, 1} or lengths != {0, 1} or summary["read"] < 16:
        raise ValueError(f"expected odd and even starts and lengths: {summary}")
