"""Case rc6_tau20us: an RC^6 shaper of unity DC gain, tau = 20 us at 25 MHz: three equal sections,
each a double real pole at p = exp(-40 ns / 20 us). A 30000 step for 30,000 samples, then 0 for
30,000. Each section's recursive part amplifies its rounding error by about 1/(1-p)^2 = 250,000:
the sum of the ||g_k||_1 is above the 393,216 of the specification's 2 LSB guarantee, and in the
settled step every section's rounding error has one sign."""

NAME = "rc6_tau20us"
SEED = 1012
REFERENCE = True
REDUCED = False

# (b0, b1, b2, a1, a2) in Q2.24: b0 = (1-p)^2, a1 = -2p, a2 = p^2, each rounded to nearest.
SECTION = (67, 0, 0, -33487390, 16710241)
STEP = 30000
STEP_SAMPLES = 30000
TAIL_SAMPLES = 30000


def build(rec, params, rng):
    del rng
    sets = [SECTION] * params.sections
    rec.settings(trig_threshold=STEP // 2, trig_hysteresis=STEP // 4)
    rec.accuracy_stream(sets, [STEP] * STEP_SAMPLES + [0] * TAIL_SAMPLES)
    return sets


def check(rec, params):
    del params
    rec.check_unclamped_stream(STEP_SAMPLES + TAIL_SAMPLES)
    if sum(out["trig_pulse"] for _, out in rec.rows) != 1:
        raise ValueError("rc6_tau20us: the step should fire exactly one trigger")
