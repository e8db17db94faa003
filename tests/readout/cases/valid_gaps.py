"""Case valid_gaps: in_valid with gaps: windows count samples, not clocks; the history and an
open window hold over a gap; a long gap inside a window keeps it open; random valid density
with random triggers (orphans where a trigger has no sample)."""

NAME = "valid_gaps"
SEED = 2014
MAX_CYCLES = 6000


def build(rec, params):
    pre = max(3, params.pre_max // 8)
    post = max(5, params.post_max // 16)
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    rec.samples(pre + 3, valid=0.5)
    rec.samples(2, trig=[0])
    rec.idle(3 * post)
    rec.samples(post + 4, valid=0.3)
    rec.drain()
    span = 2000 if params.buf_samples > 256 else 400
    rate = 1.5 / (pre + post + 1)
    for density in (0.9, 0.5, 0.2):
        trig = [offset for offset in range(span // 3) if rec.rng.random() < rate]
        rec.ready = 0.7
        rec.samples(span // 3, trig=trig, valid=density)
    rec.samples(pre + post + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    if summary["read"] < 5 or not record["orphans"]:
        raise ValueError(f"expected events read with gaps and orphans: {summary}")
