"""Case n_max: N = AVG_LOG2_MAX, the ring of 2^A samples filled and wrapped four times:
admissions back to back (the read-ahead at its tightest), gaps (the odd leaving sample after the
read register moved on), triggers and holds; the baseline the exact mean of 2^A samples."""

NAME = "n_max"
SEED = 3108
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    a = p.avg_log2_max
    ring = 1 << a
    sigma = 3.0 if p.data_w > 8 else 1.0
    length = 4 * ring + (200 if a > 4 else 300)
    rec.start(avg_log2=a, gate_threshold=p.threshold_max, gate_hold=3,
              pre_guard=min(2, p.pre_guard_max))
    base = rec.level(0.2)
    values = rec.clip(base + rec.noise(length, sigma) + 40.0 * (rec.rng.random(length) < 0.01))
    # Back to back for the first ring, then gaps of one and more clocks.
    rec.play(values[:ring + 10])
    triggers = [int(t) for t in rec.rng.integers(0, length - ring - 10, 12)]
    rec.play(values[ring + 10:], trig=triggers, valid=0.9)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec
    admitted = sum(1 for s in record["samples"] if s["admit"] and s["fate"] == "out")
    if admitted < 4 * params.ring_samples or summary["triggers"] < 10:
        raise ValueError(f"the ring should wrap four times: {admitted} admitted")
