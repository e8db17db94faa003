"""Case windows_zero: PRE = POST = 0 (both windows empty): pairs at spacing 1 and 2 and
triggers every clock, none piled up; PRE 0 with POST 4 (only the post window piles up: the first
of a pair 1 apart); PRE 4 with POST 0 (only the pre window: the second)."""

NAME = "windows_zero"
SEED = 4006
MAX_CYCLES = 1500


def build(rec, params):
    del params
    rec.windows(0, 0, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    for pre, post in ((0, 0), (0, 4), (4, 0), (0, 0)):
        rec.windows(pre, post)
        rec.flush()
        for spacing in (1, 2, 3, 5):
            rec.idle(8)
            rec.train((0, spacing))
        rec.idle(8)
        rec.idle(12, in_trig=1)
        rec.drain()


def check(rec, params, summary, record):
    del rec, params
    zero = [t for t in record["triggers"] if t["fate"] == "D" and t["PRE"] == t["POST"] == 0]
    if any(t["pileup"] for t in zero) or len(zero) < 30 or summary["pileup"] < 20:
        raise ValueError(f"no pile-up with both windows 0 expected: {summary}")
