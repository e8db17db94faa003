"""Case saturation: small shifts on large pulses: trap_sat and energy_sat at both range ends;
round half up at exact halves next to both range ends (k = 1, m = 2, M = 0, shift 1 for the
trapezoid; k = 1, m = 0 with a decay word that puts S at the half for the energy), where the
half above the top saturates and the half below the bottom does not."""

import math

NAME = "saturation"
SEED = 3013
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    rec.start(rise=k, flat=m, decay=decay, trap_shift=2, energy_shift=0, peak_delay=k)
    for amplitude in (p.data_max // 2, p.data_min // 2, p.data_max, p.data_min):
        samples = rec.exponentials(2 * k + m + 20, [(0, amplitude)], tau)
        rec.play(samples, trig=[0])
    # Half-LSB boundaries of the trapezoid: s = x(n) + x(n-1) + x(n-2), shift 1.
    rec.capture(rise=1, flat=2, decay=0, trap_shift=1, energy_shift=p.shift_max, peak_delay=0)
    high, low = p.data_max, p.data_min
    rec.halves = []
    for total in (2 * high + 1, 2 * high - 1, 2 * high - 2, 2 * low - 1, 2 * low - 3, 2 * low):
        first = max(min(total - high, high), low)
        rest = total - first
        second = max(min(rest, high), low)
        triple = [first, second, rest - second]
        cycles = rec.play(triple + [0, 0, 0])
        rec.halves.append((cycles[2], total))
    # Half-LSB boundaries of the energy: S = (Mi + 2^F) x with x = 2^(F - 1), shift 0.
    half = 1 << (p.decay_frac - 1)
    for decay_word, sign in (((1 << p.energy_w) - 1 - (1 << p.decay_frac), 1),
                             ((1 << p.energy_w) + 1 - (1 << p.decay_frac), -1)):
        if not 0 <= decay_word <= p.decay_all_ones:
            continue
        rec.capture(rise=1, flat=0, decay=decay_word, trap_shift=p.shift_max, energy_shift=0,
                    peak_delay=0)
        rec.play([0, sign * half, 0, 0, -sign * half, 0, 0], trig=[1, 4])
    rec.idle(6)


def check(rec, params, summary, record):
    p = params
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    for cycle, total in rec.halves:
        sample = by_cycle[cycle]
        value = math.floor(total / 2 + 0.5)
        want = (min(max(value, p.data_min), p.data_max), int(not p.data_min <= value <= p.data_max))
        if sample["s"] != total << p.decay_frac or (sample["trap"], sample["sat"]) != want:
            raise ValueError(f"half boundary {total}: {sample['trap']} {sample['sat']}")
    traps = {sample["trap"] for sample in record["trap"] if sample["sat"]}
    energies = {event["energy"] for event in record["energy"] if event["sat"]}
    if traps != {p.data_min, p.data_max} or energies != {p.energy_min, p.energy_max}:
        raise ValueError(f"saturation at both ends expected: {traps} {energies}")
    unsaturated_ends = [event for event in record["energy"]
                        if not event["sat"] and abs(event["ref"]) >= p.energy_max - 0.5]
    if len(unsaturated_ends) < 2 or summary["energy_sat"] < 3:
        raise ValueError("expected the energy halves at both ends")
