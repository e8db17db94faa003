"""Case orphan: in_trig without in_valid, alone, in a flush clock, during a pending capture (no
effect on it), racing status_clear in the same clock (kept) and with status_clear one clock later
(cleared), in the release clocks after reset (not registered)."""

import math

NAME = "orphan"
SEED = 3014
MAX_CYCLES = 6000


def build(rec, params):
    p = params
    k, m, j = (16, 8, 4) if p.rise_max >= 16 else (4, 2, 2)
    decay = ((1 << j) - 1) << p.decay_frac
    tau = -1.0 / math.log(1.0 - 2.0 ** -j)
    shift = int(math.log2(k)) + j
    delay = k - 1 + m // 2
    span = 2 * k + m + 10
    rec.settings(rise=k, flat=m, decay=decay, trap_shift=shift,
                 energy_shift=rec.energy_shift_for(shift), peak_delay=delay)
    rec.reset(3)
    rec.cycle(in_trig=1)
    rec.cycle(in_trig=1)
    rec.idle(4)
    rec.cycle(in_trig=1)
    rec.idle(4)
    rec.cycle(status_clear=1)
    rec.idle(3)
    rec.cycle(in_trig=1, status_clear=1)
    rec.idle(4)
    rec.cycle(in_trig=1)
    rec.cycle(status_clear=1)
    rec.idle(4)
    rec.flush(in_trig=1)
    rec.idle(4)
    rec.cycle(status_clear=1)
    # Orphans while a capture is pending, between the samples of a pulse.
    samples = rec.exponentials(span, [(0, p.data_max // 2)], tau)
    rec.play(samples[:2], trig=[0])
    for value in samples[2:delay + 4]:
        rec.cycle(in_trig=1)
        rec.cycle(in_valid=1, in_data=value)
    rec.play(samples[delay + 4:])
    rec.cycle(status_clear=1, in_valid=1, in_trig=1)
    rec.idle(3)
    rec.cycle(status_clear=1)
    rec.idle(6)


def check(rec, params, summary, record):
    del params
    flags = [out["trig_orphan"] for _, out, _ in rec.rows]
    if summary["orphans"] < 5 or summary["pileups"] or summary["events"] != 1:
        raise ValueError(f"orphans counted, no pile-up from them: {summary}")
    if flags[3:9] != [0] * 6:
        raise ValueError("an orphan in the release clocks was flagged")
    rises = sum(1 for a, b in zip(flags, flags[1:]) if b and not a)
    if rises < 4:
        raise ValueError("trig_orphan expected to rise after each clear")
    del record
