"""Case time_clear: time_clear between triggers and their decisions (every distance 0 .. POST +
5 after a trigger, PRE 1, POST 6: the stamp stays T of the trigger's clock), on a trigger's own
clock (its stamp stays, the next clock's is 0), held high for several clocks with triggers
(every stamp 0), on a flush clock and on the clock before a flush (the restart's stamp), and at
random clocks of a random train."""

NAME = "time_clear"
SEED = 4014
MAX_CYCLES = 2500


def build(rec, params):
    del params
    rng = rec.rng
    rec.windows(1, 6, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    post = rec.win(6)
    for distance in range(post + 6):
        rec.idle(5)
        rec.train((0, 3))
        rec.idle(distance)
        rec.cycle(time_clear=1)
        rec.drain()
    rec.cycle(in_trig=1, time_clear=1)
    rec.trig()
    rec.drain()
    rec.idle(5, time_clear=1, in_trig=1)
    rec.drain()
    rec.train((0, 2))
    rec.flush(time_clear=1)
    rec.train((0, 1, 5))
    rec.cycle(time_clear=1)
    rec.flush()
    rec.train((0, 3))
    rec.drain()
    for _ in range(300):
        rec.cycle(in_trig=int(rng.random() < 0.15), time_clear=int(rng.random() < 0.05))
    rec.drain()


def check(rec, params, summary, record):
    del rec, params
    zero = [t for t in record["triggers"] if t["fate"] == "D" and t["stamp"] == 0]
    if len(zero) < 5 or summary["decided"] < 60:
        raise ValueError(f"stamps across time_clear expected: {summary}")
