"""Case clear_race: counters_clear against counts: on the pins 2, 3 and 4 clocks before a
decision lands (3 before: the decision's count lands on the clearing edge and reads 1), in live
and in dead clocks (live_time reads 0 or 1 after it), held high for 6 clocks while decisions land
and clocks count, on a flush clock; status_clear against clamping captures: with the clamping
flush (the set wins), one and two clocks after it, and alone later."""

NAME = "clear_race"
SEED = 4011
MAX_CYCLES = 1500


def build(rec, params):
    rec.windows(1, 3, holdoff=2)
    rec.reset(3)
    rec.idle(2)
    rec.idle(4)
    # Decision of a trigger at t on the pins at t + 7: a clear at t + 4 lands with it.
    for offset in (3, 4, 5):
        for veto in (0, 1):
            rec.idle(5)
            for clock in range(12):
                rec.cycle(in_trig=int(clock in (0, 2)), veto=int(veto and clock >= offset),
                          counters_clear=int(clock == offset + 1))
            rec.idle(6)
    rec.train((0, 1, 4, 8, 9), length=12)
    rec.idle(6, counters_clear=1, in_trig=1)
    rec.idle(3, counters_clear=1)
    rec.drain()
    rec.flush(counters_clear=1, in_trig=1)
    rec.drain()
    # status_clear against clamping captures.
    bad = {"pre_window": params.window_max + 1}
    for delay in (0, 1, 2):
        rec.settings(**bad)
        rec.flush(status_clear=int(delay == 0))
        if delay:
            rec.idle(delay - 1)
            rec.cycle(status_clear=1)
        rec.idle(4)
        rec.cycle(status_clear=1)
        rec.idle(4)
    rec.windows(1, 3)
    rec.flush()
    rec.idle(3)
    rec.cycle(status_clear=1)
    rec.train((0, 2, 9))
    rec.drain()


def check(rec, params, summary, record):
    del params, record
    landed = [cycle for cycle, (line, out, _) in enumerate(rec.rows)
              if cycle >= 3 and rec.rows[cycle - 3][0]["counters_clear"]
              and out["decision_valid"] and out["trig_count"] == 1]
    if len(landed) < 4 or summary["config_error_rises"] != 3:
        raise ValueError(f"clears landing with a decision and clamps raced expected "
                         f"({len(landed)}): {summary}")
