"""Case isolated: triggers far apart (each more than both windows from the next) at several
window settings taken at flushes: PRE/POST 2/3, 0/0, 5/0, 0/7, 12/12 and 40/25 (at most
WINDOW_MAX), the first on the earliest registered clock after reset; every decision accepted,
POST + 4 after its trigger."""

NAME = "isolated"
SEED = 4001
MAX_CYCLES = 3000

SETTINGS = ((2, 3), (0, 0), (5, 0), (0, 7), (12, 12), (40, 25))


def build(rec, params):
    del params
    rng = rec.rng
    for index, (pre, post) in enumerate(SETTINGS):
        rec.windows(pre, post, holdoff=0)
        if index == 0:
            rec.reset(3)
            rec.idle(2)
        else:
            rec.flush()
            rec.idle(int(rng.integers(0, 4)))
        spacing = max(rec.win(pre), rec.win(post)) + 1
        for _ in range(8):
            rec.trig()
            rec.idle(spacing + int(rng.integers(0, 6)))
        rec.drain()


def check(rec, params, summary, record):
    del rec, params, record
    if summary["accepted"] != summary["triggers"] or summary["accepted"] < 40:
        raise ValueError(f"every trigger accepted expected: {summary}")
