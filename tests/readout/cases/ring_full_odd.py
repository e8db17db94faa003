"""Case ring_full_odd: events whose starts are one sample apart (PRE 3, POST 0, a trigger on
every sample), read slowly with the ring full: when one is released the next becomes the oldest
unread event with free space 1, the next write fills the ring again, and the writer's word
address equals the word holding the next event's (odd or even) start while that event's header
and stamp issue and its first word is read ahead. out_ready toggling, random, and high one clock in three."""

NAME = "ring_full_odd"
SEED = 2022
MAX_CYCLES = 6000


def build(rec, params):
    pre = min(3, params.pre_max)
    rec.settings(pre, 0)
    rec.reset(3)
    rec.idle(2)
    patterns = [lambda cycle: cycle % 2, 0.5, lambda cycle: int(cycle % 3 == 0)]
    # Each pattern fills the ring once: two at the default ring keep the case short.
    if params.buf_samples > 256:
        patterns = patterns[:2]
    for phase, pattern in enumerate(patterns):
        rec.ready = 0
        rec.samples(pre + 1 + phase)
        rec.samples(params.desc_depth + 2, trig=range(params.desc_depth + 2))
        rec.samples(params.buf_samples)
        rec.ready = pattern
        rec.samples(params.desc_depth * params.words_per_event(pre + 1) * 2)
        rec.drain()
        rec.flush()


def check(rec, params, summary, record):
    del rec, params, record
    if not summary["lost"] or not summary["dropped_fifo"]:
        raise ValueError(f"expected a full ring and a full FIFO: {summary}")
