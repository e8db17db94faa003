"""Case full_scale: pulses at full scale of both signs at the largest M (decay all ones), then
the worst-case input of the specification (full scale with the sign of each tap of h, both
orientations) at the largest k, m and M: at the shift from which nothing can saturate the
trapezoid (abs(S) reaches 2^48.003 at the default set, 2^23.02 reduced: exact, no wrap), and at
small shifts where trap_data and the energy saturate instead of wrapping."""

NAME = "full_scale"
SEED = 3006
MAX_CYCLES = 6000


def worst_case(params, negative):
    """Full scale with the sign of each tap, in time order."""
    p = params
    k, m, decay = p.rise_max, p.flat_max, p.decay_all_ones
    l = k + m
    one = 1 << p.decay_frac
    taps = ([decay + one * (j + 1) for j in range(k)] + [one * k] * m
            + [one * (k + l - 1 - j) - decay for j in range(l, k + l - 1)] + [-decay])
    high, low = (p.data_min, p.data_max) if negative else (p.data_max, p.data_min)
    return [high if tap > 0 else low for tap in reversed(taps)]


def build(rec, params):
    p = params
    rec.start()
    # Full-scale pulses, both signs, at the largest M (a decay time of about 2^(DECAY_W -
    # DECAY_FRAC) samples): the second pulse is a full-scale negative step on the first's tail.
    k, m = (16, 8) if p.rise_max >= 16 else (p.rise_max, p.flat_max)
    shift = (k.bit_length() - 1) + (p.decay_w - p.decay_frac) + 1
    rec.capture(rise=k, flat=m, decay=p.decay_all_ones, trap_shift=shift,
                energy_shift=rec.energy_shift_for(shift), peak_delay=k - 1 + m // 2)
    tau = p.m_max + 0.5
    span = 2 * k + m
    samples = rec.exponentials(3 * span + 20, [(0, p.data_max), (span + 10, p.data_min)], tau,
                               allow_clip=True)
    rec.play(samples, trig=[0, span + 10])
    rec.idle(2)
    # The worst case at the safe shift, then at small shifts.
    safe = (p.hsum_max >> p.decay_frac).bit_length() + 1
    worst = p.hsum_max << (p.data_w - 1)
    energy_safe = max(worst.bit_length() - p.decay_frac - (p.energy_w - 1), 0)
    pattern = worst_case(p, True) + worst_case(p, False)
    length = len(pattern) // 2
    rec.worst_cycles = []
    for trap_shift, energy_shift in ((safe, energy_safe), (safe - 6, energy_safe - 4)):
        rec.capture(rise=p.rise_max, flat=p.flat_max, decay=p.decay_all_ones,
                    trap_shift=trap_shift, energy_shift=energy_shift, peak_delay=length - 1)
        cycles = rec.play(pattern + [0] * 4, trig=[0, length])
        rec.worst_cycles.append((cycles[length - 1], cycles[2 * length - 1]))
        rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    p = params
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    safe_run, small_run = rec.worst_cycles
    negative, positive = (by_cycle[cycle] for cycle in safe_run)
    if not (negative["s"] < -(1 << (p.s_w - 2)) and positive["s"] >= 1 << (p.s_w - 2)):
        raise ValueError(f"worst case S {negative['s']} {positive['s']} below 2^(S_W-2)")
    if negative["sat"] or positive["sat"]:
        raise ValueError("the safe shift saturated")
    low, high = (by_cycle[cycle] for cycle in small_run)
    if not (low["sat"] and high["sat"] and low["trap"] == p.data_min
            and high["trap"] == p.data_max):
        raise ValueError("small shift: the worst case did not saturate to the range ends")
    sats = [event for event in record["energy"] if event["sat"]]
    if {event["energy"] for event in sats} != {p.energy_min, p.energy_max}:
        raise ValueError(f"energy_sat at both ends expected: {sats}")
    if summary["trap_sat"] < 2:
        raise ValueError("expected saturated trapezoid samples")
