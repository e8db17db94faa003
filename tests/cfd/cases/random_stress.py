"""Case random_stress: the random case's operation on another seed with control pulses (flush,
reset, time_clear, status_clear, captures of new settings) six times as often, so they land
while armed, between n-1 and n and with divisions in flight."""

NAME = "random_stress"
SEED = 3016
MAX_CYCLES = 4200


def build(rec, params):
    del params
    rec.random_session(4000, control=6.0)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["crossings"] < 30 or summary["events_lost"] < 1 or summary["armed_flushed"] < 1:
        raise ValueError(f"crossings, lost events and flushed pulses expected: {summary}")
