"""Case saturation: every counter driven to all ones and held there (at the reduced set, COUNT_W
6: 63; the default set runs the same pins and cannot reach 2^32 - 1): 80 accepted triggers
every clock with PRE = POST = 0, 80 piled up with PRE 1, 80 vetoed under a held veto (live_time
stops while real_time runs on), then counters_clear (every counter restarts from the count of its
clearing edge) and a few decisions more."""

NAME = "saturation"
SEED = 4010
MAX_CYCLES = 800


def build(rec, params):
    del params
    rec.windows(0, 0, holdoff=0)
    rec.reset(3)
    rec.idle(2)
    rec.idle(80, in_trig=1)
    rec.drain()
    rec.windows(1, 0)
    rec.flush()
    rec.idle(81, in_trig=1)
    rec.drain()
    rec.idle(80, in_trig=1, veto=1)
    rec.idle(10, veto=1)
    rec.drain()
    rec.cycle(counters_clear=1)
    rec.idle(10)
    rec.train((0, 1, 5), length=8)
    rec.cycle(counters_clear=1)
    rec.train((0, 4, 5))
    rec.drain()


def check(rec, params, summary, record):
    del record
    if params.count_w <= 7:
        if summary["saturated"].split(",") != ["real_time", "live_time", "trig_count",
                                               "accepted_count", "pileup_count",
                                               "vetoed_count"]:
            raise ValueError(f"every counter saturated expected: {summary}")
        out = rec.rows[-1][1]
        if out["trig_count"] >= params.count_max or out["real_time"] >= params.count_max:
            raise ValueError(f"counters restarted after the clear expected: {out}")
    if summary["accepted"] < 80 or summary["pileup"] < 80 or summary["vetoed"] < 80:
        raise ValueError(f"80 of each category expected: {summary}")
