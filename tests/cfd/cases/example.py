"""Case example: the specification's worked example, a CR-RC^4 pulse of amplitude 4000 (scaled to
DATA_W) starting 0.3 sample after sample 2, with the named settings; sample n of the timing table
on the pins in table cycle n, T(n) = n by a time_clear in the clock before. At the default
parameters: cfd_trig in table cycle 13, the time event in cycle 23 with time_coarse 9,
time_fine 401, time_gap 0."""

NAME = "example"
SEED = 3001
MAX_CYCLES = 200


def build(rec, params):
    del params
    rec.start(**rec.named())
    rec.samples([0] * 6)
    rec.sample(0, time_clear=1)
    rec.table_base = len(rec.rows)
    rec.samples([0, 0])
    rec.crrc(rec.amplitude(4000.0), 0.3, length=30)
    rec.samples([0] * 12)


def check(rec, params, summary, record):
    del record
    base = rec.table_base
    outs = [out for _, out, _ in rec.rows]
    trigs = [cycle - base for cycle, out in enumerate(outs) if out["cfd_trig"]]
    times = [cycle - base for cycle, out in enumerate(outs) if out["time_valid"]]
    if summary["events"] != 1 or len(trigs) != 1 or times != [trigs[0] + params.fine_w]:
        raise ValueError(f"one event expected: cfd_trig {trigs}, time_valid {times}")
    if params.data_w == 16:
        event = outs[base + 23]
        if trigs != [13] or (event["time_coarse"], event["time_fine"], event["time_gap"]) != (
                9, 401, 0):
            raise ValueError(f"worked example: cfd_trig {trigs}, event {event}")
