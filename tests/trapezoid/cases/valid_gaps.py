"""Case valid_gaps: exponential pulses with random valid patterns (densities 0.7, 0.4 and 0.25),
long gaps inside a flat top and inside a pending capture, a one-clock gap just before an energy
sample: the outputs are those of the same samples without gaps (trap_valid low and the outputs
held in the gaps, the capture counting valid samples)."""

import math

import check_model

NAME = "valid_gaps"
SEED = 3009
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    delay = k - 1 + m // 2
    span = 2 * k + m + 20
    long_gap = 300 if p.rise_max >= 256 else 60
    rec.start(rise=k, flat=m, decay=decay, trap_shift=shift,
              energy_shift=rec.energy_shift_for(shift), peak_delay=delay)
    # One signal, each pulse's tail decayed below 1 LSB before the next, played at three
    # densities.
    spacing = max(span, int(tau * math.log(4.0 * p.data_max)) + 2 * k + m)
    firsts = [index * spacing for index in range(6)]
    amplitudes = [(1 if index % 2 == 0 else -1) * p.data_max // 2 for index in range(6)]
    samples = rec.exponentials(6 * spacing, list(zip(firsts, amplitudes)), tau)
    cycles = []
    for index, first in enumerate(firsts):
        density = (0.7, 0.4, 0.25)[index // 2]
        cycles += rec.play(samples[first:first + spacing], trig=[0], valid=density)
    after = rec.now
    for index, first in enumerate(firsts):
        until = cycles[firsts[index + 1]] if index + 1 < len(firsts) else after
        rec.mark("exact", cycles[first], amplitudes[index], amplitudes[index], until)
    # A long gap inside the flat top, with the capture pending.
    samples = rec.exponentials(span, [(0, p.data_max // 2)], tau)
    middle = k + m // 4
    rec.play(samples[:middle], trig=[0])
    rec.idle(long_gap)
    rec.play(samples[middle:])
    # A one-clock gap just before the energy sample, and one just after the trigger.
    samples = rec.exponentials(span, [(0, -p.data_max // 3)], tau)
    rec.play(samples[:1], trig=[0])
    rec.idle(1)
    rec.play(samples[1:delay])
    rec.idle(1)
    rec.play(samples[delay:])
    rec.idle(6)


def check(rec, params, summary, record):
    del summary
    # The same pins without the clocks that carry no sample.
    lines = [line for line, _, _ in rec.rows]
    start = next(index for index, line in enumerate(lines) if line["in_valid"])
    packed = lines[:start] + [line for line in lines[start:] if line["in_valid"]]
    packed += [dict(packed[-1], in_valid=0, in_trig=0)] * 6
    _, packed_record = check_model.golden(params, packed)
    got = [(sample["trap"], sample["sat"]) for sample in record["trap"]]
    want = [(sample["trap"], sample["sat"]) for sample in packed_record["trap"]]
    events = [(event["energy"], event["sat"], event["pileup"]) for event in record["energy"]]
    want_events = [(event["energy"], event["sat"], event["pileup"])
                   for event in packed_record["energy"]]
    if got != want or events != want_events:
        raise ValueError("the outputs depend on where the gaps fall")
    gaps = sum(1 for line in lines[start:] if not line["in_valid"])
    if gaps < 200 or not record["energy"]:
        raise ValueError("expected gaps and events")
