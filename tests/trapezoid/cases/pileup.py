"""Case pileup: two pulses inside one peaking time (one event, flagged); a trigger on the energy
sample (flags the event, starts nothing) and on the sample after it (a new capture); a trigger
one before the energy sample; peak_delay 0 with triggers on consecutive samples (an event each,
never a pile-up); peak_delay 1; peak_delay PEAK_MAX with a second trigger just before its energy
sample."""

import math

NAME = "pileup"
SEED = 3008
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    delay = k - 1 + m // 2
    amplitude = p.data_max // 3
    span = 2 * k + m + 2 * delay
    rec.start(rise=k, flat=m, decay=decay, trap_shift=shift,
              energy_shift=rec.energy_shift_for(shift), peak_delay=delay)
    rec.expect = []     # (trigger offsets in a train, offsets of the events, pile-up flags)

    def train(pulses, trig, events):
        samples = rec.exponentials(span, pulses, tau, noise=0.3)
        cycles = rec.play(samples, trig=trig)
        rec.expect.append(([cycles[t] for t in trig], events))

    # Second pulse inside the first's peaking time.
    train([(0, amplitude), (delay // 2, amplitude)], [0, delay // 2], [(delay, 1)])
    # Triggers on the energy sample and the one after it.
    train([(0, amplitude)], [0, delay, delay + 1], [(delay, 1), (2 * delay + 1, 0)])
    # One before the energy sample; then one after it only.
    train([(0, -amplitude)], [0, delay - 1], [(delay, 1)])
    train([(0, -amplitude)], [0, delay + 1], [(delay, 0), (2 * delay + 1, 0)])
    rec.idle(2)
    # peak_delay 0 and 1: consecutive triggers.
    rec.capture(peak_delay=0)
    samples = rec.exponentials(span, [(0, amplitude)], tau)
    cycles = rec.play(samples, trig=range(0, 6))
    rec.expect.append((cycles[0:6], [(offset, 0) for offset in range(6)]))
    rec.capture(peak_delay=1)
    samples = rec.exponentials(span, [(0, amplitude)], tau)
    cycles = rec.play(samples, trig=range(0, 6))
    rec.expect.append((cycles[0:6], [(1, 1), (3, 1), (5, 1)]))
    rec.idle(2)
    # peak_delay PEAK_MAX, a second trigger one sample before the energy sample.
    rec.capture(peak_delay=p.peak_max)
    samples = rec.noise(p.peak_max + 8, full_scale_rate=0.0)
    cycles = rec.play([value // 64 for value in samples], trig=[0, p.peak_max - 1])
    rec.expect.append(([cycles[0], cycles[p.peak_max - 1]], [(p.peak_max, 1)]))
    rec.idle(6)


def check(rec, params, summary, record):
    del params, summary
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    for triggers, events in rec.expect:
        first = by_cycle[triggers[0]]
        got = sorted((event["sample"] - first["n"], event["pileup"])
                     for event in record["energy"] if event["trigger_cycle"] in triggers)
        if got != sorted(events):
            raise ValueError(f"triggers at {triggers}: events {got}, expected {events}")
