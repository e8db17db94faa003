"""Case orphan: in_trig high in clocks without in_valid: ignored (no event, no retrigger of an
open window, not counted in a header) and trig_orphan set; status_clear clears it, and an orphan
with status_clear in the same clock keeps it set; orphans during reset and the release clocks are
not seen."""

NAME = "orphan"
SEED = 2013
MAX_CYCLES = 6000


def build(rec, params):
    pre = min(4, params.pre_max)
    post = max(4, params.post_max // 4)
    rec.settings(pre, post)
    rec.reset(3, in_trig=1)
    rec.idle(2, in_trig=1)
    rec.samples(pre + 2)
    rec.cycle(in_trig=1)
    rec.samples(post + 4)
    rec.cycle(status_clear=1)
    rec.idle(3)
    # An open window is not extended by an orphan.
    rec.samples(post + 8, trig=[0])
    rec.cycle(in_trig=1)
    rec.idle(2)
    rec.samples(2 * post + 4, trig=[0, post - 1])
    rec.drain()
    # Orphans over a gap inside a window, then one with status_clear in the same clock.
    rec.samples(3, trig=[0])
    for _ in range(5):
        rec.cycle(in_trig=1)
    rec.samples(post + 4)
    rec.cycle(status_clear=1)
    rec.cycle(status_clear=1, in_trig=1)
    rec.idle(4)
    rec.cycle(status_clear=1)
    rec.idle(4)
    rec.drain()


def check(rec, params, summary, record):
    del params, summary
    counts = [event.trig_count for event in record["read_events"]]
    if counts != [1, 2, 1]:
        raise ValueError(f"orphans must not count as retriggers: {counts}")
    flags = [out["trig_orphan"] for _, out, _ in rec.rows]
    if flags[-1] or not any(flags) or record["orphans"] != 8:
        raise ValueError(f"trig_orphan pattern wrong ({record['orphans']} orphans)")
