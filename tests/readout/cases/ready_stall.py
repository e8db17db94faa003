"""Case ready_stall: out_ready held low longer than the buffer lasts while samples and triggers
keep coming: events are stored until the free space runs out, an open event is closed early when
the ring fills (truncated), later triggers are dropped whole and counted exactly, samples are lost
while the ring is full; then out_ready goes high and the block recovers fully: every stored event
comes out whole and new events are read."""

NAME = "ready_stall"
SEED = 2007
MAX_CYCLES = 6000


def build(rec, params):
    pre = params.pre_max // 2
    post = params.post_max // 3
    buf = params.buf_samples
    step = pre + post + post // 2
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.ready = 0
    # Sample n is the n-th written since reset (in_valid high throughout, nothing lost before the
    # ring fills). The first event starts at sample 2; the ring is full when W = 2 + BUF.
    first = pre + 2
    # Events in between, leaving room in the descriptor FIFO for the one below.
    trig = set(list(range(first, buf - post - 1 - step, step))[:params.desc_depth - 1])
    # A window opened with free = POST + 3 and retriggered past the ring-full point.
    opened = buf - post - 1
    trig.update({opened, opened + 2, opened + 4})
    # Triggers on lost samples and on a full ring.
    stall_end = buf + 3 * step
    trig.update(range(buf + 8, stall_end, step))
    rec.samples(stall_end, trig=[index for index in trig if index < stall_end])
    rec.ready = 1
    recovery = 2 * buf // 3
    rec.samples(recovery, trig=range(step, recovery, step))
    rec.samples(pre + post + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    cut = sum(1 for event in record["read_events"] if event.cut_by_ring)
    if not summary["dropped"] or not summary["lost"] or cut != 1:
        raise ValueError(f"expected drops, lost samples and one ring-full close: {summary}")
    after = [event for event in record["read_events"] if event.trigger_cycle > record["lost"][-1]]
    if len(after) < 2:
        raise ValueError(f"expected events read after the recovery: {len(after)}")
