"""Case pulses_trig: detector pulses of both signs with in_trig on a constant baseline with
noise, under several guards and holds, each from a capture after the window has filled: a guard
covering the leading edge and a hold covering the tail (the baseline stays at the constant); no
guard (the leading edge is admitted); a short hold (the tail is admitted); the largest guard
with HOLD_MAX."""

NAME = "pulses_trig"
SEED = 3104
MAX_CYCLES = 5000


def build(rec, params):
    p = params
    default = p.data_w > 8
    rise, tau = (4, 8.0) if default else (2, 2.0)
    sigma = 2.0 if default else 0.5
    amplitude = rec.level(0.35)
    pulse_length, trigger = rec.pulse_length(rise, tau, amplitude)
    tail = pulse_length - trigger
    level = rec.level(-0.05)
    setups = [
        (min(4, p.avg_log2_max), min(trigger + 1, p.pre_guard_max), min(tail, p.hold_max)),
        (min(3, p.avg_log2_max), 0, min(tail, p.hold_max)),
        (2, min(2, p.pre_guard_max), max(tail // 4, 1)),
        (min(5, p.avg_log2_max), p.pre_guard_max, p.hold_max),
    ]
    for index, (n, guard, hold) in enumerate(setups):
        values = {"avg_log2": n, "gate_threshold": p.threshold_max, "gate_hold": hold,
                  "pre_guard": guard}
        if index == 0:
            rec.start(**values)
        else:
            rec.capture(**values)
        fill = (1 << n) + 8
        spacing = max(pulse_length, hold + trigger) + (20 if default else 8)
        count = 6 if hold < 200 else 2
        length = fill + count * spacing + 20
        pulses = [(fill + k * spacing + int(rec.rng.integers(0, 6)),
                   amplitude * (1 if k % 3 else -1)) for k in range(count)]
        signal, triggers, _ = rec.train(length, level, pulses, rise, tau, sigma)
        rec.play(rec.clip(signal), trig=triggers)
        rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["triggers"] < 20 or summary["withdrawn"] < 20 or summary["held"] < 100:
        raise ValueError(f"triggered pulses expected: {summary}")
