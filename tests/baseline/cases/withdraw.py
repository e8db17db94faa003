"""Case withdraw: triggers against a full window of distinct samples, so that every admission
shows in the baseline: a trigger with the line full of admissible samples at the largest guard,
at G = 0 (only its own sample), in a clock without a sample, in consecutive clocks, with gaps in
the line, on the first sample after a flush, a retrigger inside a hold, H = 0, and a hold of
HOLD_MAX that runs out."""

NAME = "withdraw"
SEED = 3106
MAX_CYCLES = 3000


def build(rec, params):
    p = params
    level = rec.level(0.1)

    def stream(length, valid=1.0, trig=()):
        values = [level + int(v) for v in rec.rng.integers(-4, 5, length)]
        return rec.play(values, trig=trig, valid=valid)

    gmax = p.pre_guard_max
    n = min(2, p.avg_log2_max)
    rec.start(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=3, pre_guard=gmax)
    stream((1 << n) + gmax + 6)
    # The line full of admissible samples, then a trigger with its sample.
    stream(gmax + 8, trig=[gmax + 2])
    stream(gmax + 8)
    # A trigger in a clock without a sample, in the middle of admissible samples.
    stream(gmax + 2)
    rec.cycle(in_trig=1)
    stream(gmax + 8)
    # Triggers in consecutive clocks, with and without samples.
    stream(4, trig=[1, 2, 3])
    rec.cycle(in_trig=1)
    rec.cycle(in_trig=1, in_valid=1, in_data=level)
    stream(gmax + 8)
    # Gaps in the line when the trigger comes.
    stream(3 * gmax + 12, valid=0.5, trig=[gmax + 4])
    # A retrigger inside a hold of 6: the second trigger restarts it.
    rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=6,
                pre_guard=min(1, gmax))
    stream((1 << n) + 4)
    stream(30, trig=[3, 7, 16])
    # On the first sample after a flush: the window is empty, the trigger gate holds.
    rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=2, pre_guard=gmax)
    stream(12, trig=[0])
    stream(gmax + 6)
    # G = 0, H = 0: only the trigger's own sample, nothing held.
    rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=0, pre_guard=0)
    stream((1 << n) + 4)
    stream(20, trig=[2, 3, 9])
    rec.cycle(in_trig=1)
    stream(6)
    # A hold of HOLD_MAX that runs out, then admissions again.
    rec.capture(avg_log2=n, gate_threshold=p.threshold_max, gate_hold=p.hold_max,
                pre_guard=min(2, gmax))
    stream((1 << n) + 4)
    stream(p.hold_max + 20, trig=[1])
    rec.idle(gmax + 4)


def check(rec, params, summary, record):
    del rec
    if summary["trig_in_gap"] < 3 or summary["retriggers"] < 3:
        raise ValueError(f"triggers in gaps and retriggers expected: {summary}")
    # The trigger with the full line at the largest guard withdraws G + 1 admissible samples.
    g = params.pre_guard_max
    first = [w for w in record["withdraws"] if w["trig"]][0]["cycle"]
    withdrawn = [s for s in record["samples"] if first - g <= s["cycle"] <= first]
    if len(withdrawn) != g + 1 or any(s["admit"] or s["held"] for s in withdrawn):
        raise ValueError("the full line is not withdrawn")
    hold_max = [s for s in record["segments"] if s["values"]["H"] == params.hold_max][0]
    resumed = [s for s in hold_max["samples"] if s["admit"]]
    if not resumed or resumed[-1]["cycle"] < hold_max["start"] + params.hold_max:
        raise ValueError("no admission after the hold of HOLD_MAX")
