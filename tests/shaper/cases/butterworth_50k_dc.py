"""Case butterworth_50k_dc: a sixth-order Butterworth low-pass at 50 kHz and 25 MHz (bilinear
transform, section Q 0.5176, 0.7071 and 1.9319, unity DC gain in every section) driven by a constant
19356 for 12,000 samples: the step response and its settled level, poles close to DC."""

NAME = "butterworth_50k_dc"
SEED = 1010
REFERENCE = True
REDUCED = False

# (b0, b1, b2, a1, a2) in Q2.24, section 0 first.
SETS = ((654, 1309, 654, -33149390, 16374792),
        (656, 1313, 656, -33256280, 16481690),
        (660, 1320, 660, -33443018, 16668442))
LEVEL = 19356
SAMPLES = 12000


def build(rec, params, rng):
    del rng
    if params.sections != len(SETS):
        raise ValueError(f"butterworth_50k_dc is a {len(SETS)}-section filter")
    sets = list(SETS)
    rec.settings(trig_threshold=LEVEL // 2, trig_hysteresis=LEVEL // 4)
    rec.accuracy_stream(sets, [LEVEL] * SAMPLES)
    return sets


def check(rec, params):
    del params
    rec.check_unclamped_stream(SAMPLES)
    if sum(out["trig_pulse"] for _, out in rec.rows) != 1:
        raise ValueError("butterworth_50k_dc: the step should fire exactly one trigger")
