"""Case ready_random: random triggers on a continuous sample stream while out_ready is random at
several densities (90 %, 50 %, 20 %), with retriggers and drops as they come; then a drain."""

NAME = "ready_random"
SEED = 2005
MAX_CYCLES = 6000


def build(rec, params):
    pre = max(1, params.pre_max // 4)
    post = max(2, params.post_max // 6)
    rec.settings(pre, post)
    rec.reset(3)
    rec.idle(2)
    span = 1400 if params.buf_samples > 256 else 300
    rate = 3.0 / (pre + post + 1) / 2
    for density in (0.9, 0.5, 0.2):
        rec.ready = density
        trig = [offset for offset in range(span) if rec.rng.random() < rate]
        rec.samples(span, trig=trig)
    rec.samples(pre + post + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params, record
    if summary["read"] < 10:
        raise ValueError(f"too few events read: {summary}")
