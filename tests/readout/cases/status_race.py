"""Case status_clear racing every event: status_clear in the pins cycle of a dropped trigger, of
a window's closing sample, of an orphan and of a clamped capture (each event wins: the flag stays
set, the counter reads 1), and status_clear one clock later (cleared); both counters driven to
saturation (cheap at the reduced COUNT_W) and cleared racing an increment."""

NAME = "status_race"
SEED = 2016
MAX_CYCLES = 6000


def build(rec, params):
    rec.settings(0, 2)
    rec.reset(3)
    rec.idle(2)
    # A closing sample with status_clear: events_stored reads 1.
    rec.samples(4, trig=[0])
    rec.samples(3)
    rec.samples(3, trig=[0])
    rec.samples(2)
    rec.cycle(in_valid=1, status_clear=1)
    rec.samples(6)
    # The same one clock later: cleared to 0.
    rec.samples(3, trig=[0])
    rec.cycle(in_valid=1)
    rec.cycle(status_clear=1)
    rec.samples(6)
    # A dropped trigger with status_clear (FIFO full with out_ready low).
    rec.ready = 0
    rec.samples(3 * (params.desc_depth + 2), trig=range(0, 3 * (params.desc_depth + 2), 3))
    rec.cycle(in_valid=1, in_trig=1, status_clear=1)
    rec.samples(4)
    rec.cycle(in_valid=1, in_trig=1)
    rec.cycle(status_clear=1)
    rec.samples(4)
    rec.drain()
    # An orphan with status_clear, then one a clock before it.
    rec.cycle(in_trig=1, status_clear=1)
    rec.idle(3)
    rec.cycle(in_trig=1)
    rec.cycle(status_clear=1)
    rec.idle(3)
    # A clamped capture with status_clear in the flush clock, then one a clock later.
    rec.settings(params.pre_max + 1, 2)
    rec.cycle(flush=1, status_clear=1)
    rec.settings(0, 2)
    rec.idle(3)
    rec.settings(params.pre_max + 1, 2)
    rec.cycle(flush=1)
    rec.settings(0, 2)
    rec.cycle(status_clear=1)
    rec.idle(3)
    rec.cycle(status_clear=1)
    # Saturation: more closes and drops than COUNT_W counts (at the reduced set).
    runs = min(params.count_max + 3, 40)
    rec.ready = 0
    rec.flush()
    rec.settings(0, 0)
    rec.flush()
    rec.samples(runs + params.desc_depth + 2, trig=range(runs + params.desc_depth + 2))
    rec.drain()
    rec.ready = 1
    rec.samples(4 * runs, trig=range(0, 4 * runs, 4))
    rec.drain()
    rec.samples(2, trig=[0, 1], status_clear=1)
    rec.idle(4)
    rec.cycle(status_clear=1)
    rec.idle(3)


def check(rec, params, summary, record):
    del summary, record
    outs = [out for _, out, _ in rec.rows]
    stored = [out["events_stored"] for out in outs]
    dropped = [out["events_dropped"] for out in outs]
    if params.count_max < 40 and (params.count_max not in stored
                                  or params.count_max not in dropped):
        raise ValueError("counters did not saturate")
    for name in ("overflow", "config_error", "trig_orphan"):
        values = [out[name] for out in outs]
        if not any(values):
            raise ValueError(f"{name} never set")
