"""Case missed: pulses that arm and never cross within the window: a slow ramp (D 3, f 0.5, W 4:
c is already negative when the ramp reaches thr, so no sample goes from c > 0 to c <= 0), and a
step held longer than the window (D 3, W 2: its crossing would come on the third sample); enough
of them to saturate missed_count at the reduced MISSED_W; status_clear, more misses; a flush
while armed, which is not a miss."""

NAME = "missed"
SEED = 3005
MAX_CYCLES = 800


def build(rec, params):
    del params
    step = max(1, rec.level(50))
    rec.start(**rec.hand(cfd_delay=3, cross_window=4))
    rec.samples([0] * 4)
    for _ in range(18):
        rec.samples([step * index for index in range(1, 16)] + [0] * 4)
    rec.sample(0, status_clear=1)
    rec.capture(cross_window=2)
    rec.samples([0] * 4)
    for _ in range(4):
        rec.samples([rec.level(1000)] * 6 + [0] * 4)
    rec.samples([rec.level(1000)] * 2)
    rec.flush()
    rec.samples([0] * 8)


def check(rec, params, summary, record):
    del rec, record
    if summary["misses"] != 22 or summary["crossings"] or summary["armed_flushed"] != 1:
        raise ValueError(f"22 misses and one flushed pulse expected: {summary}")
    if params.missed_w <= 4 and summary["missed_count_max"] != params.missed_max:
        raise ValueError(f"missed_count should saturate: {summary}")
