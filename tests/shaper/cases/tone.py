"""Case tone: a 10 kHz tone with added noise at 25 MHz through a sixth-order Butterworth low-pass,
as in "High Speed IIR Filter Design With DSP Slices" (its filter output figure)."""

import numpy as np
from scipy import signal

import reference as ref

NAME = "tone"
SEED = 1001
REFERENCE = True
REDUCED = False

SAMPLE_RATE = 25.0e6
TONE_HZ = 10.0e3
CUTOFF_HZ = 200.0e3
SAMPLES = 10000
AMPLITUDE = 0.5     # of full scale
NOISE_RMS = 0.05    # of full scale


def coefsets(params):
    sos = signal.butter(6, CUTOFF_HZ, fs=SAMPLE_RATE, output="sos")
    # Unity DC gain in every section keeps the internal levels near the input's.
    for row in sos:
        row[0:3] *= np.sum(row[3:6]) / np.sum(row[0:3])
    return ref.quantize_sos(params, sos)


def build(rec, params, rng):
    sets = coefsets(params)
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=int(0.4 * full_scale), trig_hysteresis=int(0.3 * full_scale))
    rec.reset(4)
    rec.wait(3)
    rec.load_frame(sets)
    rec.wait(params.sections + 2)
    index = np.arange(SAMPLES)
    tone = AMPLITUDE * full_scale * np.sin(2.0 * np.pi * TONE_HZ / SAMPLE_RATE * index)
    noise = NOISE_RMS * full_scale * rng.standard_normal(SAMPLES)
    samples = np.clip(np.round(tone + noise), params.data_min, params.data_max).astype(int)
    rec.play(samples)
    rec.drain()
    return sets


def check(rec, params):
    outputs = [out for _, out in rec.rows if out["out_valid"]]
    if any(out["out_sat"] for out in outputs):
        raise ValueError("tone saturated")
    if sum(out["trig_pulse"] for _, out in rec.rows) < 3:
        raise ValueError("tone fired fewer than one trigger per period")
