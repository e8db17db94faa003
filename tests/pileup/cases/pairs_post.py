"""Case pairs_post: pairs of triggers at spacing POST - 1, POST and POST + 1 (one clock inside
the post window, on its edge, one outside), for POST 1, 2, 5, 12 and 40 (at most WINDOW_MAX - 2),
each with PRE 0 (the first is piled up exactly when the spacing is at most POST, the second is
accepted) and with PRE = POST + 2 (the second is piled up by its pre window every time)."""

NAME = "pairs_post"
SEED = 4003
MAX_CYCLES = 3000

POSTS = (1, 2, 5, 12, 40)


def build(rec, params):
    first = True
    for post in POSTS:
        post = min(post, params.window_max - 2)
        for pre in (0, post + 2):
            rec.windows(pre, post, holdoff=0)
            if first:
                rec.reset(3)
                rec.idle(2)
                first = False
            else:
                rec.flush()
            for spacing in (post - 1, post, post + 1):
                if spacing < 1:
                    continue
                rec.idle(pre + post + 2)
                rec.train((0, spacing))
            rec.drain()


def check(rec, params, summary, record):
    del rec, params
    edge = [t for t in record["triggers"] if t["fate"] == "D" and t["post_neighbours"]
            and t["post_neighbours"][0] - t["pin_cycle"] == t["POST"]]
    outside = [t for t in record["triggers"] if t["fate"] == "D" and not t["post_neighbours"]
               and t["PRE"] == 0 and t["accepted"]]
    if len(edge) < 8 or len(outside) < 10 or summary["decided"] != summary["triggers"]:
        raise ValueError(f"pairs on and outside the post window expected: {summary}")
