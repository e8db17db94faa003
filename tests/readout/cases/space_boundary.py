"""Case space_boundary: the room rule at its edge, with out_ready low so nothing is released. A
trigger with free space exactly POST + 1 is accepted and its window's last sample fills the ring
(closed normally, not truncated); after a release, a trigger with free space exactly POST is
dropped, and so is every trigger until the space is back."""

NAME = "space_boundary"
SEED = 2008
MAX_CYCLES = 6000


def build(rec, params):
    pre = 2
    post = params.post_max // 2
    buf = params.buf_samples
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.ready = 0
    # Event A on sample 4 starts at 2: free space at sample n is BUF - (n - 2).
    first = 4
    accepted = buf + 2 - (post + 1)
    rec.samples(accepted + post + 6, trig=[first, accepted])
    # Read A only: out_ready high until its last word is taken, then low again. B (from the
    # boundary trigger) is then the oldest unread event.
    rec.ready = 1
    rec.samples_until(lambda events: events["released"] is not None, 4 * buf)
    rec.ready = 0
    block = rec.block
    start_b = block.streamed[0].start if block.streamed else block.fifo[0].start
    # A trigger on sample n is judged with W = n: free = BUF - (n - start_b).
    dropped = start_b + buf - post
    written = block.write_ptr + (1 if rec.rows[-1][0]["in_valid"] else 0)
    rec.samples(dropped - written + 3, trig=[dropped - written, dropped - written + 1])
    rec.ready = 1
    rec.samples(pre + post + 4)
    rec.drain()


def check(rec, params, summary, record):
    del rec
    read = record["read_events"]
    boundary = [event for event in read if event.triggers[0] == params.buf_samples + 1
                - params.post_max // 2]
    if len(boundary) != 1 or boundary[0].truncated or boundary[0].cut_by_ring:
        raise ValueError(f"the trigger with free = POST + 1 must give a whole window: {read}")
    post = params.post_max // 2
    edge = [free for reason, free, _ in record["drop_reasons"] if reason == "space"]
    if edge[:2] != [post, post - 1] or summary["lost"] == 0:
        raise ValueError(f"expected triggers with free = POST, POST - 1 dropped: {edge}")
