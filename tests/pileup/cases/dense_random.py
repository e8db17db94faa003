"""Case dense_random: a long dense random stream, so that every record bit at every address of
the line changes many times in one run: four captures that swing POST between 5 and 101 first,
then PRE 3, POST 5, HOLDOFF 0 and 24 passes over the line (24 x LINE_DEPTH clocks, at least
2,000) with in_trig, veto and time_clear each high with probability 0.5 a clock, independently,
and the three setting pins random every clock (registered, never captured: no flush there)."""

NAME = "dense_random"
SEED = 4020
MAX_CYCLES = 26000
PASSES = 24
LEAST = 2000
DENSITY = 0.5


def build(rec, params):
    p = params
    rng = rec.rng
    rec.windows(3, 5, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    # Captures that move the upper bits of the working POST both ways twice.
    for post in (101, 5, 101, 5):
        rec.windows(3, post, holdoff=0)
        rec.flush()
        rec.idle(4)
    clocks = max(PASSES * p.line_depth, LEAST)
    for _ in range(clocks):
        rec.cycle(in_trig=int(rng.random() < DENSITY), veto=int(rng.random() < DENSITY),
                  time_clear=int(rng.random() < DENSITY),
                  pre_window=int(rng.integers(0, 1 << p.window_pin_w)),
                  post_window=int(rng.integers(0, 1 << p.window_pin_w)),
                  veto_holdoff=int(rng.integers(0, 1 << p.holdoff_pin_w)))
    rec.drain()


def check(rec, params, summary, record):
    del rec, record
    clocks = max(PASSES * params.line_depth, LEAST)
    if summary["decided"] < clocks // 4 or not summary["vetoed"] or not summary["accepted"] \
            or summary["dropped_reset"] or summary["config_error_rises"]:
        raise ValueError(f"a dense stream of decided triggers without a clamp expected: {summary}")
