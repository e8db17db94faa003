"""Case const_noise: a constant baseline with Gaussian noise at several N (a small window, the
largest, N = 1 where exact halves are frequent, N = 2), each from a capture, with self-gating
off and on (T at six and four sigma: no sample is gated): the estimate is the exact mean of the
last 2^N admitted samples in every output, and it converges to the constant within the noise of a
window's mean."""

import math

NAME = "const_noise"
SEED = 3101
MAX_CYCLES = 4000


def build(rec, params):
    p = params
    a = p.avg_log2_max
    sigma = 3.0 if p.data_w > 8 else 1.0
    parts = [
        (min(4, a), rec.level(0.1), p.threshold_max, 3 << min(4, a)),
        (a, rec.level(-0.2), int(6 * sigma), (1 << a) + 300),
        (1, rec.level(0.02), p.threshold_max, 200),
        (2, -rec.level(0.01) - 1, int(4 * sigma), 200),
    ]
    rec.notes["parts"] = []
    for index, (n, level, threshold, length) in enumerate(parts):
        values = {"avg_log2": n, "gate_threshold": threshold, "gate_hold": 2,
                  "pre_guard": min(2, p.pre_guard_max)}
        if index == 0:
            rec.start(**values)
        else:
            rec.capture(**values)
        samples = rec.clip(level + rec.noise(length, sigma))
        cycles = rec.play(samples)
        rec.notes["parts"].append((cycles[0], cycles[-1], level, sigma, n))
        rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del summary
    one = 1 << params.avg_log2_max
    outs = [out for _, out, _ in rec.rows]
    for first, last, level, sigma, n in rec.notes["parts"]:
        restored = [out for out in outs[first:last + params.pre_guard_max + 4]
                    if out["restored_ok"]]
        if not restored:
            raise ValueError(f"part from cycle {first}: no restored output")
        mean = restored[-1]["baseline_value"] / one
        bound = 5.0 * sigma / math.sqrt(1 << n) + 1.0
        if abs(mean - level) > bound:
            raise ValueError(f"part from cycle {first}: baseline {mean}, level {level}, "
                             f"bound {bound}")
    unused = [sample for sample in record["samples"] if sample["fate"] == "out"
              and not sample["admit"]]
    if unused:
        raise ValueError("every sample should be admitted (noise well below T)")
