"""Case flush: a flush while an event is being read (it finishes whole), with a second event in
the FIFO and a third open (both discarded, the open one never counted); a flush in the clock a
closed event's header would issue; a flush held high for several clocks with samples, triggers
and new settings on the pins (the last flush clock's settings are captured); a flush with the
ring full; an orphan trigger in a flush clock."""

NAME = "flush"
SEED = 2010
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max // 2
    post = params.post_max // 2
    length = pre + 1 + post
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(2 * length + 10, trig=[0, length + 5])
    # A third event open, two unread; the first read part-way.
    rec.samples(2, trig=[0])
    rec.ready = 0.5
    rec.samples(max(1, min(10, post - 3)))
    block = rec.block
    if block.open is None or len(block.fifo) != 1 or len(block.streamed) != 1:
        raise ValueError("flush while reading: expected one event streamed, one queued, one open")
    rec.flush(in_valid=1, in_trig=1)
    rec.samples(length + 20, trig=[length])
    rec.drain()
    # The clock after the closing sample: the header would issue in the clock the flush acts.
    rec.samples(pre + 2)
    rec.samples(post + 1, trig=[0])
    rec.flush(in_valid=1)
    rec.samples(4)
    rec.drain()
    if block.fifo or block.streamed:
        raise ValueError("flush in the header clock left an event")
    # Flush held high, settings changing on the pins; an orphan in a flush clock.
    for offset in range(4):
        rec.settings(offset + 1, post // (offset + 1))
        rec.cycle(flush=1, in_valid=int(offset != 2), in_trig=1)
    rec.settings(0, 0)
    rec.samples(post + 8, trig=[0])
    rec.drain()
    rec.cycle(status_clear=1)
    # Flush with the ring full: the FIFO's events are discarded, the streamed one finishes.
    rec.settings(pre, post)
    rec.flush()
    rec.ready = 0
    rec.samples(pre + 2)
    rec.samples(params.buf_samples + 20, trig=[0, length + 2, 2 * length + 4])
    rec.flush()
    rec.samples(8, trig=[3])
    rec.ready = 1
    rec.samples(length + 4)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    if summary["discarded"] < 4 or summary["flushed"] < 3 or not summary["lost"]:
        raise ValueError(f"expected discarded events and flushed samples: {summary}")
    if not record["orphans"]:
        raise ValueError("expected an orphan in a flush clock")
