"""Case impulse_m0: single-sample pulses with M = 0: the response is the trapezoid g itself (rise
k, flat top k for m + 1 samples, fall k), both signs and full scale; then the identity, k = 1,
m = 0, M = 0 at shift 0, where trap_data equals in_data for random samples over the whole range,
with random valid gaps."""

import math

NAME = "impulse_m0"
SEED = 3004
MAX_CYCLES = 6000


def segments(params):
    if params.rise_max >= 256:
        return [(16, 8, [(0, 30000), (60, params.data_min), (120, params.data_max)], 180),
                (3, 2, [(0, 1), (10, -1), (20, 12345)], 40),
                (64, 64, [(0, -25000)], 220)]
    return [(4, 2, [(0, 100), (20, params.data_min), (40, params.data_max)], 60),
            (3, 2, [(0, 1), (10, -1), (20, 77)], 40),
            (8, 8, [(0, -100)], 40)]


def build(rec, params):
    rec.start()
    rec.impulses = []
    for k, m, pulses, length in segments(params):
        shift = math.ceil(math.log2(k))
        rec.capture(rise=k, flat=m, decay=0, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
        samples = [0] * length
        for first, amplitude in pulses:
            samples[first] = amplitude
        cycles = rec.play(samples, trig=[first for first, _ in pulses])
        rec.impulses.append((cycles[0], k, m, shift, samples))
        rec.idle(2)
    # The identity.
    rec.capture(rise=1, flat=0, decay=0, trap_shift=0, energy_shift=0, peak_delay=0)
    values = rec.noise(600, full_scale_rate=0.1)
    rec.identity = rec.play(values, trig=range(0, 600, 7), valid=0.8)
    rec.identity_values = values
    rec.idle(6)


def check(rec, params, summary, record):
    del params, summary
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    for first_cycle, k, m, _, samples in rec.impulses:
        first = by_cycle[first_cycle]
        g = [min(j + 1, k, 2 * k + m - 1 - j) for j in range(2 * k + m - 1)]
        epoch = record["epochs"][first["epoch"]]
        words = [sample["s"] for sample in epoch.samples[first["n"]:]]
        frac = 1 << rec.params.decay_frac
        want = [frac * sum(samples[n - j] * g[j] for j in range(len(g)) if 0 <= n - j)
                for n in range(len(words))]
        if words != want:
            raise ValueError(f"impulse response at k {k} m {m} is not g")
    got = [by_cycle[cycle]["trap"] for cycle in rec.identity]
    if got != rec.identity_values or any(by_cycle[cycle]["fate"] != "out"
                                         for cycle in rec.identity):
        raise ValueError("identity: trap_data differs from in_data")
