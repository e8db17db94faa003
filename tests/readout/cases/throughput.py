"""Case throughput: out_ready high, long events back to back: windows retriggered to MAX_EVENT
samples (even length), one after the other on a continuous input, then a lone window of
PRE_MAX + 1 + POST_MAX. The stream reads two samples a clock on the sample words and drains
faster than the input fills: nothing is dropped or lost."""

NAME = "throughput"
SEED = 2018
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max
    post = params.post_max
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.samples(pre + 2)
    # Triggers every POST / 4 samples: each window is cut at MAX_EVENT and the next trigger after
    # its close opens the next one, sharing samples with it. The next trigger comes soon enough
    # after a close that the free space still holds POST + 1 while the closed event is read.
    span = 2 * params.max_event + params.max_event // 2
    rec.samples(span, trig=range(0, span, max(1, post // 4)))
    rec.samples(post + 2)
    rec.drain()
    rec.samples(pre + 1)
    rec.samples(post + 2, trig=[0])
    rec.samples(post + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec
    full = [event for event in record["read_events"] if event.length == params.max_event]
    if summary["dropped"] or summary["lost"] or len(full) < 2:
        raise ValueError(f"expected MAX_EVENT windows, nothing dropped or lost: {summary}")
    if summary["rate_even"] == "none" or float(summary["rate_even"]) < 2.0:
        raise ValueError(f"readout rate {summary['rate_even']} below two samples a clock")
