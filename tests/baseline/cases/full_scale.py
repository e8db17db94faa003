"""Case full_scale: windows of -2^(D-1) and of 2^(D-1) - 1 at N = AVG_LOG2_MAX (S at the ends
of its range: exact, no wrap) followed by inputs of the opposite sign (x - b beyond DATA_W both
ways: out_data clamped, out_sat, sat_sticky); the same at N = 0 and N = 1 with full-scale
samples alternating, T = 2^D - 1 so every sample is admitted."""

NAME = "full_scale"
SEED = 3109
MAX_CYCLES = 4000


def build(rec, params):
    p = params
    a = p.avg_log2_max
    ring = 1 << a
    low, high = p.data_min, p.data_max
    rec.start(avg_log2=a, gate_threshold=p.threshold_max, gate_hold=0, pre_guard=0)
    rec.play([low] * ring + [high] * ring + [low] * ring + [high] * 8)
    rec.idle(4)
    rec.cycle(status_clear=1)
    for n in (0, 1):
        rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=0,
                    pre_guard=min(1, p.pre_guard_max))
        rec.play([low, high, high, low, low, high, 0, low, high, None, low, None, high, -1,
                  high, 1, low, low])
        rec.idle(4)


def check(rec, params, summary, record):
    del rec
    a = params.avg_log2_max
    baselines = {s["baseline"] for s in record["samples"] if s["full"]}
    if params.data_min << a not in baselines or params.data_max << a not in baselines:
        raise ValueError("S should reach both ends of its range")
    if not summary["sat_high"] or not summary["sat_low"]:
        raise ValueError(f"saturation at both ends expected: {summary}")
