"""Case reset_mid: rst_n low mid-pulse, during a pending capture and with the energy sample in
flight (the event lost when rst_n is low in its output clock, seen when reset follows it), for
one clock and for several; settings changed during reset and captured at release; triggers and
orphans in the two release clocks never registered; sticky flags cleared by reset."""

import math

NAME = "reset_mid"
SEED = 3011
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
    rec.expect = []

    def release():
        # The two release clocks: a sample with a trigger and an orphan, never registered.
        rec.cycle(in_valid=1, in_trig=1)
        rec.cycle(in_trig=1)

    # Mid-pulse, one clock of reset, a clamped setting to be cleared by it.
    rec.capture(**dict(base, rise=0))
    rec.capture(**base)
    samples = rec.exponentials(span, [(0, amplitude)], tau)
    cycles = rec.play(samples[:k], trig=[0])
    rec.expect.append((cycles[0], False))
    rec.cycle(in_trig=1)
    rec.reset(1)
    release()
    rec.play(samples[k:])
    # Pending, three clocks of reset, new settings during it.
    samples = rec.exponentials(span, [(0, -amplitude)], tau)
    cycles = rec.play(samples[:delay // 2], trig=[0])
    rec.expect.append((cycles[0], False))
    rec.settings(rise=k + 1, peak_delay=delay - 1)
    rec.reset(3)
    release()
    rec.play(samples[delay // 2:], trig=[1])
    rec.settings(**base)
    rec.flush()
    # The energy sample in flight: rst_n low 1 .. 5 clocks after its pins clock.
    for after in (1, 2, 3, 4, 5):
        samples = rec.exponentials(span, [(0, amplitude)], tau)
        cycles = rec.play(samples[:delay + 1], trig=[0])
        rec.expect.append((cycles[0], after == 5))
        rec.play(samples[delay + 1:delay + after])
        rec.reset(2)
        release()
        rec.play(samples[delay + after:])
    rec.idle(6)


def check(rec, params, summary, record):
    del params
    events = {event["trigger_cycle"]: event for event in record["energy"]}
    for cycle, expected in rec.expect:
        if (cycle in events) != expected:
            raise ValueError(f"trigger at cycle {cycle}: event {cycle in events}, expected "
                             f"{expected}")
    if summary["in_reset"] < 5 or summary["cut"] < 10 or summary["orphans"]:
        raise ValueError(f"expected samples in reset and cut, no orphan registered: {summary}")
    outs = [out for _, out, _ in rec.rows]
    lines = [line for line, _, _ in rec.rows]
    if any(any(out.values()) for line, out in zip(lines, outs) if not line["rst_n"]):
        raise ValueError("an output not 0 in reset")
