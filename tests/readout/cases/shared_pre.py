"""Case shared_pre: triggers closer than PRE after the previous event's last sample, so the new
window's pre part holds samples of the previous window; with out_ready low for a while both are
unread at once and both come out whole."""

NAME = "shared_pre"
SEED = 2003
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max
    post = max(2, params.post_max // 4)
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.samples(pre + 3)
    for gap in (1, 2, pre // 2, pre - 1, pre, pre + 1):
        # Trigger at offset 0 closes at offset post; the next trigger `gap` samples after that.
        rec.samples(post + gap, trig=[0])
    rec.samples(post + 4)
    rec.drain()
    rec.ready = 0
    rec.samples(pre + 3)
    for gap in (1, pre // 3, pre - 2):
        rec.samples(post + gap, trig=[0])
    rec.samples(post + 4)
    rec.idle(40)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    shared = 0
    events = record["read_events"]
    for before, after in zip(events, events[1:]):
        shared += int(after.start <= before.end)
    if shared < 6 or summary["dropped"] or summary["short"]:
        raise ValueError(f"expected windows sharing samples: {shared} shared, {summary}")
