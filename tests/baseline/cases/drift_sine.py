"""Case drift_sine: a sine baseline (amplitude a sixty-fourth of full scale, period far above
the pulse spacing) under detector pulses with in_trig, noise, and self-gating on as well (T well
above the noise and the window's lag); the .ref file gives the true sine per output sample."""

import numpy as np

NAME = "drift_sine"
SEED = 3103
MAX_CYCLES = 4000


def build(rec, params):
    p = params
    default = p.data_w > 8
    length = 3200 if default else 1500
    rise, tau = (4, 8.0) if default else (2, 2.0)
    sigma = 2.0 if default else 0.5
    amplitude = rec.level(0.4)
    pulse_length, trigger = rec.pulse_length(rise, tau, amplitude)
    hold = min(pulse_length - trigger, p.hold_max)
    rec.drift = True
    rec.start(avg_log2=min(4, p.avg_log2_max), gate_threshold=rec.level(0.02) if default else 6,
              gate_hold=hold, pre_guard=min(trigger + 1, p.pre_guard_max))
    spacing = pulse_length + (60 if default else 12)
    firsts = []
    position = 2 * spacing
    while position < length - pulse_length:
        firsts.append(position)
        position += spacing + int(rec.rng.integers(0, spacing))
    pulses = [(first, amplitude) for first in firsts]
    n = np.arange(length, dtype=np.float64)
    sine = rec.level(1 / 64) * np.sin(2 * np.pi * n / (length / 1.5)) + rec.level(0.05)
    signal, triggers, base = rec.train(length, sine, pulses, rise, tau, sigma)
    rec.play(rec.clip(signal), trig=triggers, truth=base)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["triggers"] < 8 or summary["restored"] < 500:
        raise ValueError(f"pulses and restored samples expected: {summary}")
