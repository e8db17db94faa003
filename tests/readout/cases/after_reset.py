"""Case after_reset: triggers in the first samples after reset release, after a flush and after
a ring-full gap, where the history is shorter than PRE: the event starts at the first sample
written since then and is flagged short. A trigger in the two release clocks is not captured;
with PRE 0 nothing is short."""

NAME = "after_reset"
SEED = 2004
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max
    post = max(2, params.post_max // 8)
    rec.settings(pre, post)
    rec.reset(3)
    # The first two clocks with rst_n high are the synchronizer's: their trigger is not seen.
    rec.samples(post + 8, trig=[0, 2])
    rec.drain()
    rec.reset(2)
    rec.samples(post + 8, trig=[4])
    rec.drain()
    # After a flush the history restarts.
    rec.samples(pre + 4)
    rec.flush()
    rec.samples(post + 8, trig=[1])
    rec.drain()
    rec.flush(in_valid=1, in_trig=1)
    rec.samples(post + 8, trig=[0])
    rec.drain()
    # After a ring-full gap: hold out_ready low until samples are lost, trigger just after.
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(post + 2, trig=[0])
    rec.samples(params.buf_samples)
    rec.ready = 1
    rec.samples_until(lambda events: events["released"] is not None, params.buf_samples)
    rec.samples(post + 8, trig=[1])
    rec.drain()
    # PRE 0: never short.
    rec.settings(0, post)
    rec.flush()
    rec.samples(post + 8, trig=[0])
    rec.drain()


def check(rec, params, summary, record):
    del rec
    shorts = [event.short for event in record["read_events"]]
    if summary["short"] < 5 or summary["lost"] == 0 or shorts[-1]:
        raise ValueError(f"expected short events after reset, flush and gap: {shorts}, {summary}")
    starts = [event.length for event in record["read_events"] if event.short]
    if min(starts) != max(2, params.post_max // 8) + 1:
        raise ValueError(f"first event after release should hold only its post part: {starts}")
