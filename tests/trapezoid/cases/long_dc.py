"""Case long_dc: DC at both range ends, with the largest M and with M = 0: s = C k l exactly,
whatever M (the filter is FIR and its accumulators cannot drift); the step between the two ends
crosses the full range. At a small k and m each level is held for 6 to 12 times k + l (16 to 30
times at the reduced set); at the largest k and m, within the case's cycle budget, for 800
samples against k + l = 768 at the default set (150 against 24 reduced)."""

import math

NAME = "long_dc"
SEED = 3007
MAX_CYCLES = 6000


def segments(params):
    p = params
    if p.rise_max >= 256:
        return [(16, 8, p.decay_all_ones, 500), (16, 8, 0, 250),
                (p.rise_max, p.flat_max, p.decay_all_ones, 800)]
    return [(2, 1, p.decay_all_ones, 150), (2, 1, 0, 80),
            (p.rise_max, p.flat_max, p.decay_all_ones, 150)]


def build(rec, params):
    p = params
    rec.start()
    rec.dc = []
    for k, m, decay, held in segments(params):
        l = k + m
        shift = math.ceil(math.log2(k * l))
        rec.capture(rise=k, flat=m, decay=decay, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k + l)
        for level in ((p.data_max, p.data_min) if decay else (p.data_min, p.data_max)):
            cycles = rec.play([level] * held, trig=[0])
            rec.dc.append((cycles, level, k, l))
        rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    del summary
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    for cycles, level, k, l in rec.dc:
        settled = [by_cycle[cycle] for cycle in cycles[k + l - 1:]]
        want = level * k * l << params.decay_frac
        if not settled or any(sample["s"] != want for sample in settled
                              if sample["fate"] == "out"):
            raise ValueError(f"DC {level} at k {k} l {l}: s differs from C k l")
    del rec
