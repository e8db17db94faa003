"""Case step_m0: steps with M = 0. The response is the running sum of the trapezoid g, a smooth
S-shaped rise that reaches A k l at n0 + k + l - 2 and stays there (not a trapezoid); with
2^sh = k l at the largest k and m the plateau is the step height itself. Steps up and back down,
both signs, a trigger on each step taking the sample where the plateau is reached."""

import math

NAME = "step_m0"
SEED = 3003
MAX_CYCLES = 6000


def segments(params):
    if params.rise_max >= 256:
        # k, m, step height, samples held, samples after
        return [(16, 8, 30000, 200, 100), (16, 8, -20000, 120, 80),
                (params.rise_max, params.flat_max, params.data_min, 900, 10)]
    return [(4, 2, 100, 60, 40), (4, 2, -90, 40, 30),
            (params.rise_max, params.flat_max, params.data_min, 40, 10)]


def build(rec, params):
    rec.start()
    rec.marks_step = []
    for k, m, height, held, after in segments(params):
        l = k + m
        shift = math.ceil(math.log2(k * l))
        rec.capture(rise=k, flat=m, decay=0, trap_shift=shift,
                    energy_shift=rec.energy_shift_for(shift), peak_delay=k + l - 2)
        rec.play([0] * 5)
        cycles = rec.play([height] * held + [0] * after, trig=[0])
        rec.marks_step.append((cycles[0], height, k, l, shift))
        rec.idle(2)
    rec.idle(6)


def check(rec, params, summary, record):
    del summary
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    for first_cycle, height, k, l, shift in rec.marks_step:
        first = by_cycle[first_cycle]
        samples = record["epochs"][first["epoch"]].samples
        n0 = first["n"]
        plateau = height * k * l << params.decay_frac
        words = [sample["s"] for sample in samples[n0:n0 + k + l + 2]]
        if words[k + l - 2] != plateau or words[k + l - 3] == plateau or words[-1] != plateau:
            raise ValueError(f"step of {height} at k {k} l {l}: plateau not reached at "
                             f"n0 + k + l - 2")
        rises = [b - a for a, b in zip(words, words[1:k + l - 1])]
        if any(rise * height <= 0 for rise in rises):
            raise ValueError("step response not monotonic up to the plateau")
        del shift
