"""Case tone_butterworth_20k: the requirement's tone, 10 kHz of amplitude 20,000 at 25 MHz with
gaussian noise of sigma 2,000, through a sixth-order Butterworth low-pass at 20 kHz (bilinear
transform, unity DC gain in every section); 30,000 samples, none of them clipped."""

import numpy as np

NAME = "tone_butterworth_20k"
SEED = 1011
REFERENCE = True
REDUCED = False

# (b0, b1, b2, a1, a2) in Q2.24, section 0 first.
SETS = ((105, 211, 105, -33391870, 16615076),
        (106, 211, 106, -33435169, 16658375),
        (106, 212, 106, -33510413, 16733621))
SAMPLE_RATE = 25.0e6
TONE_HZ = 10.0e3
AMPLITUDE = 20000.0
NOISE_SIGMA = 2000.0
SAMPLES = 30000


def stimulus(params, rng):
    index = np.arange(SAMPLES)
    tone = AMPLITUDE * np.sin(2.0 * np.pi * TONE_HZ / SAMPLE_RATE * index)
    samples = np.round(tone + NOISE_SIGMA * rng.standard_normal(SAMPLES)).astype(int)
    # The stimulus is the requirement's as it is: a sample outside the ADC range fails the case.
    if samples.min() < params.data_min or samples.max() > params.data_max:
        raise ValueError("tone_butterworth_20k: a stimulus sample is outside the ADC range")
    return samples


def build(rec, params, rng):
    if params.sections != len(SETS):
        raise ValueError(f"tone_butterworth_20k is a {len(SETS)}-section filter")
    sets = list(SETS)
    rec.settings(trig_threshold=int(AMPLITUDE) // 2, trig_hysteresis=int(AMPLITUDE) // 2)
    rec.accuracy_stream(sets, stimulus(params, rng))
    return sets


def check(rec, params):
    del params
    rec.check_unclamped_stream(SAMPLES)
    # Twelve tone periods: one trigger per period after the filter has settled.
    if sum(out["trig_pulse"] for _, out in rec.rows) < 10:
        raise ValueError("tone_butterworth_20k fired fewer than ten triggers")
