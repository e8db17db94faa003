"""Case drift_ramp: a slow baseline ramp over a thirty-second of full scale under detector pulses
(linear leading edge, exponential decay) with in_trig from a leading-edge discriminator, noise;
the guard covers the leading edge, the hold the tail; T = 2^D - 1 (the trigger gate alone). The
.ref file gives the true ramp per output sample; the largest deviation of baseline_value from it
is the window's lag on the ramp."""

import numpy as np

NAME = "drift_ramp"
SEED = 3102
MAX_CYCLES = 4000


def build(rec, params):
    p = params
    default = p.data_w > 8
    length = 3200 if default else 1500
    rise, tau = (4, 8.0) if default else (2, 2.0)
    sigma = 2.0 if default else 0.5
    amplitude = rec.level(0.3)
    pulse_length, trigger = rec.pulse_length(rise, tau, amplitude)
    hold = min(pulse_length - trigger, p.hold_max)
    rec.drift = True
    rec.start(avg_log2=min(5, p.avg_log2_max), gate_threshold=p.threshold_max, gate_hold=hold,
              pre_guard=min(trigger + 1, p.pre_guard_max))
    spacing = pulse_length + (40 if default else 16)
    firsts = []
    position = 2 * spacing
    while position < length - pulse_length:
        firsts.append(position)
        position += spacing + int(rec.rng.integers(0, spacing))
    pulses = [(first, amplitude * (1 if index % 4 else -1)) for index, first in enumerate(firsts)]
    ramp = np.linspace(-rec.level(1 / 64), rec.level(1 / 64), length)
    signal, triggers, base = rec.train(length, ramp, pulses, rise, tau, sigma)
    rec.play(rec.clip(signal), trig=triggers, truth=base)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["triggers"] < 8 or summary["restored"] < 500:
        raise ValueError(f"pulses and restored samples expected: {summary}")
