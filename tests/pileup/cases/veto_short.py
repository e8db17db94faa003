"""Case veto_short: veto pulses of one clock with HOLDOFF 0 (only the veto clock is dead) and
HOLDOFF 1 (the veto clock and the next), triggers one clock before, on, one and two clocks after
the veto (PRE = POST = 0, so the veto alone decides); then PRE = POST = 2: a vetoed trigger with a
neighbour (vetoed, not piled up) and a trigger whose only neighbour is vetoed (piled up);
one-clock vetoes back to back."""

NAME = "veto_short"
SEED = 4008
MAX_CYCLES = 1500


def pulse(rec, offset):
    """A one-clock veto at clock 4 of an 12-clock stretch, a trigger at 4 + offset."""
    for clock in range(12):
        rec.cycle(veto=int(clock == 4), in_trig=int(clock == 4 + offset))


def build(rec, params):
    del params
    rec.windows(0, 0, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    for holdoff in (0, 1):
        rec.windows(0, 0, holdoff=holdoff)
        rec.flush()
        rec.idle(3)
        for offset in (-1, 0, 1, 2):
            pulse(rec, offset)
        rec.drain()
    for holdoff in (0, 1):
        rec.windows(2, 2, holdoff=holdoff)
        rec.flush()
        rec.idle(5)
        rec.cycle(veto=1, in_trig=1)        # vetoed, the next is its neighbour
        rec.trig()
        rec.idle(8)
        rec.trig()                          # piled up by the vetoed one after it
        rec.cycle(veto=1, in_trig=1)
        rec.idle(8)
        for _ in range(3):
            rec.cycle(veto=1)
            rec.cycle(in_trig=1)
        rec.drain()


def check(rec, params, summary, record):
    del rec, params
    lonely = [t for t in record["triggers"] if t["fate"] == "D" and t["pileup"]
              and all(record["dead"][n] is not None
                      for n in t["pre_neighbours"] + t["post_neighbours"])]
    if summary["vetoed"] < 8 or not lonely or summary["accepted"] < 4:
        raise ValueError(f"vetoes of one clock and vetoed neighbours expected: {summary}")
