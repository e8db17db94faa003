"""Case time_clear: stamps against the time base with time_clear pulses: a trigger in the clock
of a time_clear (stamped with that clock's T), in the clock after (stamped 0), a retrigger after a
clear (the stamp stays the first trigger's), time_clear held high for a while, and time_clear in
reset (no effect: the time base is in reset)."""

NAME = "time_clear"
SEED = 2015
MAX_CYCLES = 6000


def build(rec, params):
    post = min(6, params.post_max)
    rec.settings(1, post)
    rec.reset(3, time_clear=1)
    rec.idle(2)
    rec.samples(40, trig=[5])
    rec.cycle(in_valid=1, in_trig=1, time_clear=1)
    rec.samples(post + 3)
    rec.cycle(time_clear=1)
    rec.samples(post + 3, trig=[0])
    rec.samples(post + 3, trig=[0])
    rec.cycle(in_valid=1, time_clear=1)
    rec.samples(post + 3, trig=[0, 2])
    rec.samples(3, trig=[0])
    rec.cycle(in_valid=1, time_clear=1)
    rec.samples(post + 3, trig=[1])
    for _ in range(10):
        rec.cycle(in_valid=1, time_clear=1)
    rec.samples(post + 3, trig=[0])
    rec.idle(200)
    rec.samples(post + 3, trig=[0])
    rec.drain()


def check(rec, params, summary, record):
    del rec, params, summary
    stamps = [event.stamp for event in record["read_events"]]
    if stamps[2] != 0 or 0 not in stamps[5:] or len(set(stamps)) < 5:
        raise ValueError(f"stamps after time_clear {stamps}")
