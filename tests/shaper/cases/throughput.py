"""Case throughput: 3000 samples with adc_valid held high, detector-like pulses on noise through a
sixth-order Bessel low-pass shaper (1 MHz at 25 MHz), one set, no gaps."""

import numpy as np
from scipy import signal

import reference as ref

NAME = "throughput"
SEED = 1007
REFERENCE = True
REDUCED = False

SAMPLE_RATE = 25.0e6
CUTOFF_HZ = 1.0e6
SAMPLES = 3000
PULSES = 12
DECAY_SAMPLES = 60.0


def coefsets(params):
    sos = signal.bessel(6, CUTOFF_HZ, fs=SAMPLE_RATE, output="sos", norm="phase")
    for row in sos:
        row[0:3] *= np.sum(row[3:6]) / np.sum(row[0:3])
    return ref.quantize_sos(params, sos)


def build(rec, params, rng):
    sets = coefsets(params)
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=full_scale // 5, trig_hysteresis=full_scale // 20)
    rec.reset(4)
    rec.wait(3)
    rec.load_frame(sets)
    rec.wait(params.sections + 2)
    index = np.arange(SAMPLES)
    samples = 0.01 * full_scale * rng.standard_normal(SAMPLES)
    for start in np.sort(rng.choice(SAMPLES - 100, PULSES, replace=False)):
        amplitude = rng.uniform(0.1, 0.8) * full_scale
        tail = index[start:] - start
        samples[start:] += amplitude * np.exp(-tail / DECAY_SAMPLES)
    samples = np.clip(np.round(samples), params.data_min, params.data_max).astype(int)
    rec.play(samples)
    rec.drain()
    return sets


def check(rec, params):
    del params
    valid_in = [line["adc_valid"] for line, _ in rec.rows]
    first = valid_in.index(1)
    if sum(valid_in) < 2000 or not all(valid_in[first:first + sum(valid_in)]):
        raise ValueError("throughput case does not hold adc_valid high for 2000 samples or more")
