"""Case flush_mid: a flush with a trigger pending at every distance d = 0 .. POST + 2 before it
(PRE 2, POST 6: decided exactly when d >= POST + 1, the flush clock's own trigger dropped), with
pairs that straddle the flush (never neighbours); a flush during a hold-off (the dead time runs
on); flush held high for 4 clocks with triggers under it (all dropped); new settings at the
flush with triggers pending: POST up (6 to 11), down (11 to 3), to 0 and from 0; a trigger on the
first clock after a flush."""

NAME = "flush_mid"
SEED = 4012
MAX_CYCLES = 2500


def build(rec, params):
    del params
    rec.windows(2, 6, holdoff=4)
    rec.reset(3)
    rec.idle(2)
    post = rec.win(6)
    for distance in range(post + 3):
        rec.idle(12)
        if distance == 0:
            rec.flush(in_trig=1)
        else:
            rec.trig()
            rec.idle(distance - 1)
            rec.flush()
        rec.drain()
    # A pair straddling the flush: 1 before and 1 after, both within PRE and POST.
    rec.idle(10)
    rec.train((0, 8))
    rec.flush()
    rec.trig()
    rec.drain()
    # Flush during a hold-off: the trigger after the flush is still vetoed.
    rec.idle(10)
    rec.cycle(veto=1)
    rec.flush()
    rec.train((0, 1, 3, 8))
    rec.drain()
    # Flush held high with triggers.
    rec.idle(10)
    rec.train((0, 2))
    rec.idle(4, flush=1, in_trig=1)
    rec.train((0, 1, 4))
    rec.drain()
    # New settings at the flush with triggers pending.
    for pre, new_post in ((2, 11), (2, 3), (1, 0), (2, 5), (0, 0), (3, 2)):
        rec.idle(6)
        rec.train((0, 2, 9, 11))
        rec.idle(3)
        rec.windows(pre, new_post)
        rec.flush(in_trig=1)
        rec.train((0, 1, 3, 7))
        rec.drain()


def check(rec, params, summary, record):
    del rec, params, record
    if summary["dropped_flush"] < 20 or summary["restarts"] < 20 or summary["vetoed"] < 1:
        raise ValueError(f"triggers dropped by flushes expected: {summary}")
