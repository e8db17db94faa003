"""Case every_clock: in_trig held high for runs longer than POST, with PRE 2 and POST 0, 1, 3,
10 and 40 (at most WINDOW_MAX): a decision every clock for as many clocks as the run is long,
each POST + 4 after its trigger (the first piled up by its post window only, the last by its pre
window only; with POST 0 the first is accepted); a run of 100 clocks; a run through a flush."""

NAME = "every_clock"
SEED = 4005
MAX_CYCLES = 2500

POSTS = (0, 1, 3, 10, 40)


def build(rec, params):
    del params
    rec.windows(2, POSTS[0], holdoff=0)
    rec.reset(3)
    rec.idle(2)
    for index, post in enumerate(POSTS):
        if index:
            rec.windows(2, post)
            rec.flush()
        post = rec.win(post)
        for length in (post + 2, post + 5, 2 * post + 7):
            rec.idle(post + 4)
            rec.idle(length, in_trig=1)
        rec.drain()
    rec.idle(100, in_trig=1)
    rec.drain()
    rec.windows(2, 3)
    rec.idle(20, in_trig=1)
    rec.flush(in_trig=1)
    rec.idle(20, in_trig=1)
    rec.drain()


def check(rec, params, summary, record):
    del params, record
    run = longest = 0
    for _, out, _ in rec.rows:
        run = run + 1 if out["decision_valid"] else 0
        longest = max(longest, run)
    if longest < 100 or summary["dropped_flush"] < 4:
        raise ValueError(f"a decision every clock for 100 clocks expected ({longest}): "
                         f"{summary}")
