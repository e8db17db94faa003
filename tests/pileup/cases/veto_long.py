"""Case veto_long: a veto high for 20 clocks with HOLDOFF 5 and PRE = POST = 1, triggers during
it, on its last clock, in the hold-off, on the last hold-off clock and the clock after (live
again); a veto retriggered inside its hold-off (the dead time ends HOLDOFF after the last veto
clock); HOLDOFF_MAX, with triggers on its last dead clock and the first live one; a flush during
a hold-off that captures a shorter HOLDOFF (the running hold-off keeps its length, the next veto
takes the new one); live_time standing still through every dead clock."""

NAME = "veto_long"
SEED = 4009
MAX_CYCLES = 3500


def build(rec, params):
    del params
    rec.windows(1, 1, holdoff=5)
    rec.reset(3)
    rec.idle(2)
    rec.idle(6)
    for clock in range(20):
        rec.cycle(veto=1, in_trig=int(clock in (0, 7, 19)))
    # Hold-off 5: dead for 5 more clocks; triggers on the 1st, 3rd, 5th, and 3 after.
    rec.train((0, 2, 4, 7), length=12)
    # Retriggered: veto 3, 3 clocks low (in the hold-off), veto 2 more.
    rec.idle(3, veto=1)
    rec.idle(3)
    rec.idle(2, veto=1)
    rec.train((4, 5, 7), length=12)
    rec.drain()
    # HOLDOFF_MAX.
    holdoff = rec.hold(1023)
    rec.windows(1, 1, holdoff=holdoff)
    rec.flush()
    rec.idle(4)
    rec.cycle(veto=1)
    rec.idle(holdoff - 3)
    rec.train((0, 3, 6), length=10)     # the last dead clock at 2, live from 3
    rec.drain()
    # A flush in a hold-off of 12 captures HOLDOFF 2: the running one still ends 12 after.
    long_holdoff = rec.hold(12)
    rec.windows(1, 1, holdoff=long_holdoff)
    rec.flush()
    rec.idle(4)
    rec.cycle(veto=1)
    rec.idle(3)
    rec.windows(1, 1, holdoff=2)
    rec.flush()
    rec.train([long_holdoff - 5, long_holdoff - 4, long_holdoff + 1], length=long_holdoff + 3)
    rec.cycle(veto=1)
    rec.train((1, 2, 3, 6), length=8)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    holdoff_only = [t for t in record["triggers"] if t["fate"] == "D"
                    and record["dead"][t["pin_cycle"]] == "holdoff"]
    if summary["vetoed"] < 10 or len(holdoff_only) < 5 or summary["accepted"] < 2 \
            or summary["live_clocks"] >= summary["real_clocks"]:
        raise ValueError(f"vetoes during veto and hold-off expected: {summary}")
