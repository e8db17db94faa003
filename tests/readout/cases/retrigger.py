"""Case retrigger: triggers inside an open window's post part extend it by POST from the new
trigger; retriggers keep an event open up to MAX_EVENT samples, where it closes truncated; a
trigger on an event's last sample extends it, one on the sample after starts a new event whose
pre part shares samples with it; a trigger on every sample (the trigger count saturates at 255
where MAX_EVENT allows)."""

NAME = "retrigger"
SEED = 2002
MAX_CYCLES = 6000


def build(rec, params):
    pre = max(1, params.pre_max // 5)
    post = max(4, params.post_max // 8)
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.samples(2 * pre + 2)
    # Two triggers in one window, the second half way through the post part.
    rec.samples(post // 2 + post + 4, trig=[0, post // 2])
    rec.drain()
    # Retriggers every post/2 samples until MAX_EVENT cuts the window.
    step = max(1, post // 2)
    span = params.max_event + post
    rec.samples(span, trig=range(0, span, step))
    rec.samples(pre + post + 4)
    rec.drain()
    # A trigger on the last sample of a window, then one on the sample right after the next end.
    rec.samples(post + 1 + post + 1 + post + 4, trig=[0, post, 2 * post + 1])
    rec.drain()
    # A trigger on every sample of a whole event.
    rec.samples(params.max_event - pre, trig=range(params.max_event - pre))
    rec.samples(pre + post + 4)
    rec.drain()


def check(rec, params, summary, record):
    del rec
    if summary["truncated"] < 2 or summary["dropped"]:
        raise ValueError(f"expected two events truncated at MAX_EVENT: {summary}")
    counts = [event.trig_count for event in record["read_events"]]
    lengths = [event.length for event in record["read_events"]]
    if params.max_event - params.pre_max // 5 >= 255 and 255 not in counts:
        raise ValueError(f"no event with its trigger count saturated: {counts}")
    if params.max_event not in lengths:
        raise ValueError(f"no event of MAX_EVENT samples: {lengths}")
