"""Case fifo_full: the descriptor FIFO full with space left in the ring. One-sample windows
(PRE 0, POST 0) with a trigger on every sample: with out_ready low, one event goes on the stream,
DESC_DEPTH fill the FIFO and the rest are dropped; with out_ready high the stream (four words an
event) is slower than the triggers, so the FIFO fills again and drops follow a fixed pattern,
including triggers judged in the clock a header pops a full FIFO (room is from the start of the
clock). Then POST 1 and a drain: full recovery."""

NAME = "fifo_full"
SEED = 2009
MAX_CYCLES = 6000


def build(rec, params):
    depth = params.desc_depth
    rec.settings(0, 0)
    rec.reset(3)
    rec.idle(2)
    rec.ready = 0
    rec.samples(depth + 6, trig=range(depth + 6))
    rec.idle(5)
    rec.ready = 1
    rec.samples(8 * depth, trig=range(8 * depth))
    rec.drain()
    rec.ready = 0.5
    rec.samples(8 * depth, trig=range(0, 8 * depth))
    rec.drain()
    rec.settings(0, 1)
    rec.flush()
    rec.ready = 0
    rec.samples(3 * depth, trig=range(0, 3 * depth, 2))
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    if summary["dropped_fifo"] < 10 or summary["dropped_space"] or summary["lost"]:
        raise ValueError(f"expected drops for a full FIFO only: {summary}")
