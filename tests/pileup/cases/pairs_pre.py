"""Case pairs_pre: pairs of triggers at spacing PRE - 1, PRE and PRE + 1 (one clock inside the
pre window, on its edge, one outside), for PRE 1, 2, 5, 12 and 40 (at most WINDOW_MAX - 2), each
with POST 0 (the second is piled up exactly when the spacing is at most PRE, the first is
accepted) and with POST = PRE + 2 (the first is piled up by its post window every time)."""

NAME = "pairs_pre"
SEED = 4002
MAX_CYCLES = 3000

PRES = (1, 2, 5, 12, 40)


def build(rec, params):
    first = True
    for pre in PRES:
        pre = min(pre, params.window_max - 2)
        for post in (0, pre + 2):
            rec.windows(pre, post, holdoff=0)
            if first:
                rec.reset(3)
                rec.idle(2)
                first = False
            else:
                rec.flush()
            for spacing in (pre - 1, pre, pre + 1):
                if spacing < 1:
                    continue
                rec.idle(pre + post + 2)
                rec.train((0, spacing))
            rec.drain()


def check(rec, params, summary, record):
    del rec, params
    edge = [t for t in record["triggers"] if t["fate"] == "D" and t["pre_neighbours"]
            and t["pin_cycle"] - t["pre_neighbours"][-1] == t["PRE"]]
    outside = [t for t in record["triggers"] if t["fate"] == "D" and not t["pre_neighbours"]
               and t["POST"] == 0 and t["accepted"]]
    if len(edge) < 8 or len(outside) < 10 or summary["decided"] != summary["triggers"]:
        raise ValueError(f"pairs on and outside the pre window expected: {summary}")
