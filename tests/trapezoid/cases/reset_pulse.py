"""Case reset_pulse: rst_n pulses low between two clock edges, high at every rising edge (it falls
after the falling clock edge and rises before the next rising edge), amid pulses and triggers with
peak_delay 5: with a capture pending and an earlier energy held on the pins; with the energy
sample in flight; with an orphan trigger and a clamped flush capture on the pins of the clock
before; in the first release clock of another. Each clears every output at once; the flops leave
reset after the second edge with rst_n high, which captures the settings again, and the events
after it come as specified."""

import math

NAME = "reset_pulse"
SEED = 3031
MAX_CYCLES = 6000
PEAK_DELAY = 5


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    span = 2 * k + m + PEAK_DELAY + 10
    amplitude = p.data_max // 2
    base = {"rise": k, "flat": m, "decay": decay, "trap_shift": shift,
            "energy_shift": rec.energy_shift_for(shift), "peak_delay": PEAK_DELAY}
    rec.start(**base)
    rec.pulses = []
    rec.expect = []

    def pulse(**pins):
        # The pulse and the release clock after it, whose sample and trigger are never
        # registered.
        rec.pulses.append(rec.now)
        rec.reset_pulse(**pins)
        rec.cycle(in_valid=1, in_trig=1)

    def train(sign, trig=(0,), count=span):
        samples = rec.exponentials(count, [(0, sign * amplitude)], tau, noise=0.3)
        return rec.play(samples, trig=trig)

    # An event whose energy stays on the pins, then a capture pending at the pulse.
    cycles = train(1)
    rec.expect.append((cycles[0], True))
    cycles = train(-1, count=PEAK_DELAY - 2)
    rec.expect.append((cycles[0], False))
    pulse(in_valid=1, in_trig=1)
    cycles = train(1)
    rec.expect.append((cycles[0], True))
    # The energy sample in flight: its pins one to four clocks before the pulse.
    for after in (1, 2, 3, 4):
        cycles = train(-1, count=PEAK_DELAY + after)
        rec.expect.append((cycles[0], False))
        pulse(in_valid=1)
        cycles = train(1)
        rec.expect.append((cycles[0], True))
    # An orphan trigger, then a flush capturing out-of-range settings, on the clock before a
    # pulse: neither flag is set.
    rec.cycle(in_trig=1)
    pulse()
    train(1, trig=())
    rec.settings(**dict(base, rise=0))
    rec.flush()
    pulse()
    rec.settings(**base)
    cycles = train(-1)
    rec.expect.append((cycles[0], True))
    # A pulse in the first release clock of another, samples on both.
    cycles = train(1, count=PEAK_DELAY)
    rec.expect.append((cycles[0], False))
    rec.pulses.append(rec.now)
    rec.reset_pulse(in_valid=1, in_trig=1)
    pulse(in_valid=1, in_trig=1)
    cycles = train(1)
    rec.expect.append((cycles[0], True))
    rec.idle(6)


def check(rec, params, summary, record):
    del params
    events = {event["trigger_cycle"]: event for event in record["energy"]}
    for cycle, expected in rec.expect:
        if (cycle in events) != expected:
            raise ValueError(f"trigger at cycle {cycle}: event {cycle in events}, expected "
                             f"{expected}")
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    for cycle in rec.pulses:
        if lines[cycle]["rst_n"] or not lines[cycle]["rst_pulse"]:
            raise ValueError(f"pulse in cycle {cycle}: not a pulse")
        # Every output 0 from the pulse through the first cycle out of reset.
        for offset in range(3):
            if any(outs[cycle + offset].values()):
                raise ValueError(f"pulse in cycle {cycle}: an output not 0 in cycle "
                                 f"{cycle + offset}")
    first = rec.pulses[0]
    if not outs[first - 1]["energy"]:
        raise ValueError("no energy held on the pins before the first pulse")
    if summary["orphans"] or summary["clamps"] or summary["cut"] < 6:
        raise ValueError(f"expected no orphan or clamp registered, samples cut: {summary}")
