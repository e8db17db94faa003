"""Case n_zero: N = 0 (the window is the last admitted sample; the leaving sample from the first
history register) with the ring's write pointer wrapping several times, triggers and a hold, then
with self-gating as a slew limiter (T small: a step larger than T is gated, a smaller one
followed); N = 1 (the second history register), with exact halves of both signs."""

NAME = "n_zero"
SEED = 3107
MAX_CYCLES = 4500


def build(rec, params):
    p = params
    ring = p.ring_samples
    level = rec.level(-0.1)
    rec.start(avg_log2=0, gate_threshold=p.threshold_max, gate_hold=2,
              pre_guard=min(1, p.pre_guard_max))
    length = 3 * ring + 40
    values = [level + int(v) for v in rec.rng.integers(-20, 21, length)]
    triggers = [int(t) for t in rec.rng.integers(0, length, length // 60)]
    rec.play(values, trig=triggers, valid=0.95)
    # Self-gating with T = 3: steps of 2 are followed, a step of 8 gated.
    rec.capture(avg_log2=0, gate_threshold=3, gate_hold=0, pre_guard=0)
    steps = []
    value = 0
    for index in range(60):
        value += 2 if index % 10 < 6 else -2
        steps += [value, None]
        if index % 15 == 7:
            steps += [value + 8, None]
    rec.play(steps)
    # N = 1: halves of both signs are frequent.
    rec.capture(avg_log2=1, gate_threshold=p.threshold_max, gate_hold=1,
                pre_guard=min(2, p.pre_guard_max))
    values = [int(v) for v in rec.rng.integers(-6, 7, min(3 * ring + 40, 300))]
    rec.play(values, trig=[int(t) for t in rec.rng.integers(0, len(values), 20)], valid=0.9)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec
    a = params.avg_log2_max
    # x - S / 2 is an exact half when 2 x - S is odd (S = b / 2^(A-1) at N = 1).
    doubled = [2 * s["x"] - (s["baseline"] >> (a - 1)) for s in record["samples"]
               if s["n"] == 1 and s["full"] and s["fate"] == "out"]
    halves = [d for d in doubled if d % 2]
    if summary["self_gates"] < 3 or not any(d > 0 for d in halves) \
            or not any(d < 0 for d in halves):
        raise ValueError(f"self-gating steps and halves of both signs expected: {summary}")
