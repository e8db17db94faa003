"""Case random: random settings taken at flushes (now and then out of range), random baselines
with noise and slow drift, detector pulses of random amplitude and sign with and without in_trig,
stray triggers, random valid density, short resets, flushes held for a few clocks and status_clear
pulses, on a fixed seed."""

import numpy as np

NAME = "random"
SEED = 3115
MAX_CYCLES = 6000


def random_settings(rec, params):
    p = params
    rng = rec.rng
    widths = {"avg_log2": p.avg_pin_w, "gate_hold": p.hold_pin_w, "pre_guard": p.guard_pin_w}
    values = {
        "avg_log2": int(rng.integers(0, min(p.avg_log2_max, 6) + 1)),
        "gate_threshold": int(rng.choice([rec.level(0.002) + 2, rec.level(0.01) + 3,
                                          rec.level(0.05), p.threshold_max, 0])),
        "gate_hold": int(rng.integers(0, min(p.hold_max, 40) + 1)),
        "pre_guard": int(rng.integers(0, p.pre_guard_max + 1)),
    }
    if rng.random() < 0.3:
        name = str(rng.choice(list(widths)))
        top = {"avg_log2": p.avg_log2_max, "gate_hold": p.hold_max,
               "pre_guard": p.pre_guard_max}[name]
        values[name] = int(rng.integers(top + 1, 1 << widths[name]))
        if name == "gate_hold":
            values[name] = top + 1
    return values


def build(rec, params):
    p = params
    rng = rec.rng
    default = p.data_w > 8
    cycles = 4500 if default else 2500
    rec.start(**random_settings(rec, params))
    valid = 1.0
    level = 0.0
    while rec.now < cycles:
        choice = rng.random()
        if choice < 0.06:
            valid = float(rng.choice([0.4, 0.8, 1.0, 1.0]))
        elif choice < 0.18:
            rec.settings(**random_settings(rec, params))
            for _ in range(int(rng.choice([1, 1, 1, 2, 3]))):
                rec.flush(in_valid=int(rng.random() < 0.5), in_trig=int(rng.random() < 0.3),
                          status_clear=int(rng.random() < 0.2))
        elif choice < 0.21:
            rec.reset(int(rng.integers(1, 4)), in_valid=1)
            rec.idle(2)
        elif choice < 0.30:
            in_valid = int(rng.random() < 0.5)
            rec.cycle(status_clear=int(rng.random() < 0.7), in_valid=in_valid,
                      in_data=int(level), in_trig=int(rng.random() < 0.5))
        else:
            length = int(rng.integers(20, 120))
            if rng.random() < 0.1:
                level = float(rng.uniform(-0.3, 0.3)) * p.data_max
            level = min(max(level + float(rng.uniform(-0.005, 0.005)) * p.data_max,
                            -0.4 * p.data_max), 0.4 * p.data_max)
            slope = float(rng.uniform(-0.002, 0.002)) * p.data_max / 100.0
            rise = int(rng.integers(1, 5))
            tau = float(rng.choice([2.0, 4.0, 8.0]))
            count = int(rng.poisson(length / 150.0))
            pulses = [(int(first), float(rng.uniform(0.05, 0.6)) * float(rng.choice([1, -1]))
                       * p.data_max) for first in rng.integers(0, length, count)]
            base = level + slope * np.arange(length)
            signal, triggers, _ = rec.train(length, base, pulses, rise, tau,
                                            float(rng.choice([0.0, 0.5, 3.0])))
            if rng.random() < 0.3:
                triggers = []           # self-gating alone
            triggers = set(triggers) | {int(t) for t in rng.integers(0, length, 1)}
            rec.play(rec.clip(signal), trig=triggers, valid=valid)
    rec.idle(p.pre_guard_max + 4)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["captures"] < 10 or summary["self_gates"] < 5 or summary["triggers"] < 10 \
            or summary["restored"] < 300:
        raise ValueError(f"a varied session expected: {summary}")
