"""Case settings: every setting out of range, one at a time, at max + 1 and at the pin's all
ones (clamped at capture, config_error, cleared by status_clear between); N changed by a flush;
G and H at 0 and at their maximum with a trigger; T = 0 (every sample not exactly at the baseline
is gated) and T = 2^D - 1 (never); setting pins changed between captures (no effect until the
next flush). A short probe after each capture: samples, a trigger, a clear."""

NAME = "settings"
SEED = 3113
MAX_CYCLES = 5000


def build(rec, params):
    p = params
    widths = {name: (1 << width) - 1 for name, width in
              (("avg_log2", p.avg_pin_w), ("gate_hold", p.hold_pin_w),
               ("pre_guard", p.guard_pin_w))}
    tops = {"avg_log2": p.avg_log2_max, "gate_hold": p.hold_max, "pre_guard": p.pre_guard_max}
    level = rec.level(0.02)
    base = {"avg_log2": min(2, p.avg_log2_max), "gate_threshold": p.threshold_max,
            "gate_hold": 2, "pre_guard": min(1, p.pre_guard_max)}

    def probe(fill=None):
        n = rec.working["N"]
        length = (fill if fill is not None else min(1 << n, 16)) + 12
        values = [level + int(v) for v in rec.rng.integers(-5, 6, length)]
        rec.play(values, trig=[length - 6])
        rec.idle(rec.working["G"] + 3)
        rec.cycle(status_clear=1)
        rec.idle(2)

    rec.start(**dict(base, avg_log2=tops["avg_log2"] + 1))
    probe()
    for name in ("avg_log2", "gate_hold", "pre_guard"):
        for value in (tops[name] + 1, widths[name], tops[name]):
            rec.capture(**dict(base, **{name: value}))
            probe()
    # Pins changed without a flush: no effect on the running window.
    rec.capture(**base)
    probe(1 << base["avg_log2"])
    rec.settings(avg_log2=0, gate_hold=p.hold_max + 1, pre_guard=0)
    probe(8)
    # N changed by a flush; G and H at 0 and at their maximum.
    for values in ({"avg_log2": min(1, p.avg_log2_max)},
                   {"avg_log2": min(3, p.avg_log2_max), "pre_guard": 0, "gate_hold": 0},
                   {"pre_guard": p.pre_guard_max, "gate_hold": p.hold_max}):
        rec.capture(**dict(base, **values))
        probe(1 << rec.working["N"])
    rec.idle(p.hold_max + 2)
    # T = 0 at N = 0: only samples equal to the last admitted one are admitted.
    rec.capture(avg_log2=0, gate_threshold=0, gate_hold=0, pre_guard=0)
    rec.play([5, None, 5, None, 6, None, 5, None, 4, None, 5, None, 5])
    rec.idle(4)
    rec.capture(avg_log2=0, gate_threshold=p.threshold_max, gate_hold=0, pre_guard=0)
    rec.play([p.data_min, None, p.data_max, None, p.data_min, None, 0])
    rec.idle(4)


def check(rec, params, summary, record):
    del rec
    if summary["clamps"] != 7:
        raise ValueError(f"seven clamping captures expected: {summary}")
    clamped = [s["values"] for s in record["segments"] if s["clamped"]]
    if not any(v["N"] == params.avg_log2_max for v in clamped) \
            or not any(v["H"] == params.hold_max for v in clamped) \
            or not any(v["G"] == params.pre_guard_max for v in clamped):
        raise ValueError("every pin's clamp expected")
    zero = [s for s in record["segments"][-2]["samples"]]
    if [s["admit"] for s in zero] != [1, 1, 0, 1, 0, 1, 1]:
        raise ValueError(f"T = 0: admissions {[s['admit'] for s in zero]}")
