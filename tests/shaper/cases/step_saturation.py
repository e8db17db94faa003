"""Case step_saturation: full-scale steps of both polarities through a set whose every section has
a DC gain of 2, so every section clamps; status_clear while saturating and after."""

import math

import reference as ref

NAME = "step_saturation"
SEED = 1003
REFERENCE = False
REDUCED = True

DC_GAIN = 2.0
POLE_RADIUS = 0.9
POLE_ANGLE = 0.3
STEP_SAMPLES = 300
REST_SAMPLES = 200


def coefsets(params):
    row = ref.section_sos(POLE_RADIUS, POLE_ANGLE, 0.0, 0.0)
    denominator_dc = 1.0 - 2.0 * POLE_RADIUS * math.cos(POLE_ANGLE) + POLE_RADIUS**2
    row[0:3] = (DC_GAIN * denominator_dc, 0.0, 0.0)
    return ref.quantize_sos(params, [row] * params.sections)


def step(rec, params, level, samples):
    full = level in (params.data_min, params.data_max)
    rec.play([level] * samples, ovr=[int(full)] * samples)


def build(rec, params, rng):
    del rng
    sets = coefsets(params)
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=full_scale // 2, trig_hysteresis=full_scale // 4)
    rec.reset(4)
    rec.wait(3)
    rec.load_frame(sets)
    rec.wait(params.sections + 2)
    step(rec, params, params.data_max, STEP_SAMPLES)
    # A clear while every section keeps clamping: the set at the same edge wins.
    rec.cycle(adc_valid=1, adc_data=params.data_max, adc_ovr=1, status_clear=1)
    step(rec, params, params.data_max, 20)
    step(rec, params, 0, REST_SAMPLES)
    rec.cycle(status_clear=1)
    rec.wait(10)
    rec.settings(trig_negative=1)
    step(rec, params, params.data_min, STEP_SAMPLES)
    step(rec, params, 0, REST_SAMPLES)
    rec.cycle(status_clear=1)
    rec.wait(5)
    # Half-scale steps: the second section onwards still clamps.
    rec.settings(trig_negative=0)
    step(rec, params, full_scale // 2, STEP_SAMPLES // 2)
    step(rec, params, -(full_scale // 2), STEP_SAMPLES // 2)
    step(rec, params, 0, REST_SAMPLES)
    rec.drain()
    return sets


def check(rec, params):
    all_bits = (1 << params.sections) - 1
    stickies = [out["sat_sticky"] for _, out in rec.rows]
    outputs = [out["out_data"] for _, out in rec.rows if out["out_valid"] and out["out_sat"]]
    if all_bits not in stickies:
        raise ValueError("not every section clamped")
    if params.data_max not in outputs or params.data_min not in outputs:
        raise ValueError("the output did not reach both range ends")
    if not any(out["trig_pulse"] for _, out in rec.rows):
        raise ValueError("no trigger")
