"""Case flush_mid: a flush mid-pulse (new settings from the flush clock's pins), during a pending
capture (no event), with the energy sample on the pins in the flush clock and one and two clocks
before it (dropped in flight: no event) and three before it (the event happens); a flush held for
several clocks with samples, triggers and changing settings on the pins (the last one captured);
a flush with an orphan trigger and one without a sample; outputs and flags held through it."""

import math

NAME = "flush_mid"
SEED = 3010
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    delay = k - 1 + m // 2
    span = 2 * k + m + delay + 10
    amplitude = p.data_max // 2
    base = {"rise": k, "flat": m, "decay": decay, "trap_shift": shift,
            "energy_shift": rec.energy_shift_for(shift), "peak_delay": delay}
    rec.start(**base)
    rec.expect = []     # (trigger pins cycle, event expected)

    def pulse_until(stop, sign=1):
        samples = rec.exponentials(span, [(0, sign * amplitude)], tau, noise=0.3)
        cycles = rec.play(samples[:stop], trig=[0])
        return samples, cycles

    # Mid-pulse, in the rise: a flush with other settings, then the rest of the pulse.
    samples, cycles = pulse_until(k // 2)
    rec.expect.append((cycles[0], False))
    rec.capture(**dict(base, rise=max(k // 2, 1), flat=m + 1))
    rec.play(samples[k // 2:])
    rec.capture(**base)
    # During the pending capture.
    samples, cycles = pulse_until(delay // 2, -1)
    rec.expect.append((cycles[0], False))
    rec.flush(in_valid=1, in_data=samples[delay // 2])
    rec.play(samples[delay // 2 + 1:])
    # The energy sample in the flush clock, one, two and three clocks before it.
    for before in (0, 1, 2, 3):
        samples, cycles = pulse_until(delay + before)
        rec.expect.append((cycles[0], before == 3))
        stop = len(cycles)
        if before:
            rec.flush(in_valid=1, in_data=samples[stop])
        else:
            rec.flush(in_valid=1, in_data=samples[stop], in_trig=1)
        rec.play(samples[stop + 1:])
    # Flush held for four clocks, samples, triggers and settings changing on the pins.
    rec.play(rec.exponentials(span, [(0, amplitude)], tau), trig=[0])
    rec.cycle(status_clear=1)
    for clock in range(4):
        rec.settings(peak_delay=delay + clock, flat=m + clock % 2)
        rec.cycle(flush=1, in_valid=int(clock != 2), in_trig=1,
                  in_data=int(rec.rng.integers(p.data_min, p.data_max + 1)))
    rec.settings(**base)
    cycles = rec.play(rec.exponentials(span, [(0, -amplitude)], tau), trig=[0])
    rec.expect.append((cycles[0], True))
    rec.held_flush_delay = delay + 3
    # An orphan trigger in a flush clock, a flush without a sample.
    rec.flush(in_trig=1)
    rec.play(rec.exponentials(span // 2, [(0, amplitude)], tau))
    rec.flush()
    rec.play(rec.exponentials(span // 2, [(0, amplitude)], tau))
    rec.idle(6)


def check(rec, params, summary, record):
    del params
    events = {event["trigger_cycle"]: event for event in record["energy"]}
    for cycle, expected in rec.expect:
        if (cycle in events) != expected:
            raise ValueError(f"trigger at cycle {cycle}: event {cycle in events}, expected "
                             f"{expected}")
    held = [epoch for epoch in record["epochs"] if epoch.values["peak_delay"]
            == rec.held_flush_delay]
    if not held or not record["orphans"] or summary["dropped"] < 6:
        raise ValueError(f"held flush, orphan in a flush clock or drops missing: {summary}")
