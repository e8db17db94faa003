"""Case impulse_near_circle: an impulse, then a small step, through sections whose conjugate pole
pairs lie at radius 0.995 and 0.999, gains chosen so that nothing saturates."""

import math

import numpy as np
from scipy import signal

import reference as ref

NAME = "impulse_near_circle"
SEED = 1002
REFERENCE = True
REDUCED = False

# (pole radius, pole angle, numerator before scaling): band-pass zeros at DC and Nyquist for the
# two resonators, a double zero at Nyquist for the last section.
SECTIONS = ((0.995, math.pi / 16, (1.0, 0.0, -1.0)), (0.999, math.pi / 4, (1.0, 0.0, -1.0)),
            (0.9, math.pi / 3, (1.0, 2.0, 1.0)))
IMPULSE = 0.6       # of full scale
STEP = 0.05         # of full scale
IMPULSE_TAIL = 6000
STEP_LENGTH = 3000
PEAK = 0.6          # target peak level of every section output, of full scale


def stimulus(params):
    full_scale = 1 << (params.data_w - 1)
    samples = np.zeros(1 + IMPULSE_TAIL + STEP_LENGTH)
    samples[0] = round(IMPULSE * full_scale)
    samples[1 + IMPULSE_TAIL:] = round(STEP * full_scale)
    return samples.astype(int)


def coefsets(params):
    full_scale = 1 << (params.data_w - 1)
    samples = stimulus(params).astype(np.float64)
    rows = []
    level = samples
    for radius, angle, numerator in SECTIONS[:params.sections]:
        row = ref.section_sos(radius, angle, 0.0, 0.0)
        row[0:3] = numerator
        response = signal.sosfilt(row[np.newaxis, :], level)
        gain = min(PEAK * full_scale / np.max(np.abs(response)), 1.9)
        row[0:3] *= gain
        rows.append(row)
        level = response * gain
    return ref.quantize_sos(params, np.array(rows))


def build(rec, params, rng):
    del rng
    sets = coefsets(params)
    rec.settings(trig_threshold=(1 << (params.data_w - 1)) // 4,
                 trig_hysteresis=(1 << (params.data_w - 1)) // 8)
    rec.reset(4)
    rec.wait(3)
    rec.load_frame(sets)
    rec.wait(params.sections + 2)
    rec.play(stimulus(params))
    rec.drain()
    return sets


def check(rec, params):
    del params
    if any(out["out_sat"] for _, out in rec.rows if out["out_valid"]):
        raise ValueError("impulse_near_circle saturated")
