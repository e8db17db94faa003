"""Case reset_mid: rst_n asserted mid-stream: while an event is part-read (the stream stops at
once, out_valid included), with events in the FIFO and one open; a one-clock reset; a reset
inside the two release clocks; a reset with the ring full. After each, events read normally and
the counters start from zero."""

NAME = "reset_mid"
SEED = 2011
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max // 3
    post = params.post_max // 3
    length = pre + 1 + post
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(2 * length + 4, trig=[0, length + 1])
    rec.samples(2, trig=[0])
    rec.ready = 1
    rec.samples(2)
    if not rec.block.streamed or not rec.block.fifo or rec.block.open is None:
        raise ValueError("reset mid-stream: expected an event part-read and one open")
    rec.reset(1)
    rec.samples(pre + length + 4, trig=[pre + 1])
    rec.drain()
    # Reset inside the release clocks.
    rec.reset(2)
    rec.samples(1, trig=[0])
    rec.reset(1)
    rec.samples(post + 6, trig=[2])
    rec.drain()
    # Reset with the ring full.
    rec.ready = 0
    rec.samples(params.buf_samples + length, trig=[pre + 1, pre + length + 3])
    rec.reset(2)
    rec.ready = 1
    rec.samples(pre + length + 6, trig=[pre + 2])
    rec.drain()


def check(rec, params, summary, record):
    del params, summary
    cut = 0
    for line, out, _ in rec.rows:
        if not line["rst_n"] and out["out_valid"]:
            raise ValueError("out_valid high in reset")
    words = [event for event in record["events"] if event.words and event.words[-1].take is None]
    cut = len(words)
    if cut < 1 or not record["lost"]:
        raise ValueError("expected an event cut part-read by reset and a full ring")
