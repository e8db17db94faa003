"""Case exp_matched: exponential pulses with M matched: M = 2^j - 1 against a = 1 - 2^-j with
2^sh = k (M + 1), where the flat top is the amplitude itself, and decay times with the nearest M
at k = RISE_MAX; amplitudes up to full scale of both signs, later pulses on earlier tails, a
trigger on each first sample taking the middle of the flat top. Targets: flat top within 1 LSB
(of the amplitude for the exact M), tail within 1 LSB of 0."""

import math

NAME = "exp_matched"
SEED = 3001
MAX_CYCLES = 6000


def segments(params):
    high, low = params.data_max, params.data_min
    if params.rise_max >= 256:
        # j, k, m, samples, pulses (first sample, amplitude)
        exact = [(4, 16, 8, 450, [(0, high), (150, low), (300, 12345)]),
                 (8, 64, 32, 900, [(0, 16000), (300, 12000), (600, -20000)]),
                 (12, 128, 64, 800, [(0, 15000), (400, -15000)]),
                 (16, 256, 16, 600, [(0, -30000)])]
        # decay time, k, m, samples, sign
        nearest = [(10.0, 256, 16, 600, 1), (300.0, 256, 16, 600, -1),
                   (5000.0, 256, 16, 600, 1)]
    else:
        exact = [(2, 4, 2, 120, [(0, high), (40, low), (80, 50)]),
                 (4, 8, 4, 180, [(0, 100), (60, -100), (120, 60)]),
                 (6, 8, 8, 120, [(0, 100), (60, -100)]),
                 (8, 8, 8, 120, [(0, 100), (60, -100)])]
        nearest = [(10.0, 8, 8, 60, 1), (50.0, 8, 8, 60, -1), (200.0, 8, 8, 60, 1)]
    return exact, nearest


def build(rec, params):
    exact, nearest = segments(params)
    rec.start()
    for j, k, m, length, pulses in exact:
        decay = ((1 << j) - 1) << params.decay_frac
        shift = int(math.log2(k)) + j
        rec.capture(rise=k, flat=m, decay=decay, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
        rec.pulses("exact", length, pulses, tau=-1.0 / math.log(1.0 - 2.0 ** -j))
        rec.idle(2)
    for tau, k, m, length, sign in nearest:
        decay = rec.matched_decay(tau)
        shift = rec.nearest_shift(k, decay)
        ratio = k * (decay / (1 << params.decay_frac) + 1) / (1 << shift)
        amplitude = sign * int(0.8 * params.data_max / max(ratio, 1.0))
        rec.capture(rise=k, flat=m, decay=decay, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
        rec.pulses("matched", length, [(0, amplitude)], tau=tau, height_ratio=ratio)
        rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    del params, record
    pulses = sum(len(entry[4]) for entry in segments(rec.params)[0]) + len(segments(rec.params)[1])
    if summary["flat_pulses"] != pulses or summary["events"] != pulses or summary["pileups"]:
        raise ValueError(f"expected {pulses} measured pulses and events: {summary}")
    for key in ("flat_span", "flat_dev", "tail"):
        if float(summary[key]) > 1:
            raise ValueError(f"{key} {summary[key]} LSB above the 1 LSB target")
