"""Case exp_mismatched: the pulses of exp_matched with M too small and too large: the flat top
slopes and a tail follows the trapezoid, of the opposite sign to the mismatch (above zero for a
positive pulse when M is too small, an undershoot when it is too large); exact against the
model."""

import math

NAME = "exp_mismatched"
SEED = 3002
MAX_CYCLES = 6000


def segments(params):
    if params.rise_max >= 256:
        # j (decay 2^-j), k, m, samples, pulses, M too small, M too large
        return [(4, 16, 8, 400, [(0, 20000), (200, -20000)], 8.0, 30.0),
                (8, 64, 32, 500, [(0, 16000)], 180.0, 360.0),
                (8, 256, 16, 800, [(0, -16000)], 200.0, 320.0)]
    return [(4, 8, 4, 140, [(0, 60), (70, -60)], 8.0, 30.0),
            (6, 8, 8, 120, [(0, 60)], 40.0, 90.0)]


def build(rec, params):
    rec.start()
    for j, k, m, length, pulses, small, large in segments(params):
        shift = int(math.log2(k)) + j
        for kind, decay_value in (("small", small), ("large", large)):
            decay = int(decay_value * (1 << params.decay_frac))
            rec.capture(rise=k, flat=m, decay=decay, trap_shift=shift,
                        energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
            rec.pulses(kind, length, pulses, tau=-1.0 / math.log(1.0 - 2.0 ** -j))
            rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    del params, summary, record
    for entry in rec.measured:
        mark = entry["mark"]
        sign = 1 if mark["amplitude"] > 0 else -1
        if mark["kind"] == "large":
            sign = -sign
        extreme = max(entry["tail"], key=abs)
        if extreme * sign <= 1:
            raise ValueError(f"{mark['kind']} M: tail {extreme} not visible with the expected "
                             f"sign after the pulse at cycle {mark['first_cycle']}")
