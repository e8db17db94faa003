"""Case random: random pulse trains (exponentials of random amplitude, time and decay, on noise
and a baseline, clipped as an ADC clips) with random settings taken at flushes (matched and
mismatched M, shifts near the flat top and small ones, now and then out of range), random valid
density, triggers on the pulses and at random, status_clear pulses and short resets."""

NAME = "random"
SEED = 3015
MAX_CYCLES = 6000
CYCLES = 4200


def random_settings(rec, params):
    p = params
    rng = rec.rng
    k_top = min(p.rise_max, 48) if rng.random() < 0.8 else p.rise_max
    k = int(rng.integers(1, k_top + 1))
    m = int(rng.integers(0, min(p.flat_max, 32) + 1))
    tau = float(rng.choice([4.0, 20.0, 100.0, 1000.0, 30000.0]))
    decay = rec.matched_decay(tau)
    if rng.random() < 0.3:
        decay = int(rng.integers(0, p.decay_all_ones + 1))
    shift = rec.nearest_shift(k, decay) + int(rng.integers(-2, 3))
    values = {"rise": k, "flat": m, "decay": decay, "trap_shift": max(shift, 0),
              "energy_shift": rec.energy_shift_for(max(shift, 0)),
              "peak_delay": max(k - 1 + m // 2 + int(rng.integers(-3, 4)), 0)}
    if rng.random() < 0.1:
        name = str(rng.choice(["rise", "flat", "trap_shift", "peak_delay"]))
        width = {"rise": p.rise_pin_w, "flat": p.flat_pin_w, "trap_shift": p.shift_pin_w,
                 "peak_delay": p.peak_pin_w}[name]
        values[name] = int(rng.integers(0, 1 << width))
    return values, tau


def build(rec, params):
    p = params
    rng = rec.rng
    values, tau = random_settings(rec, params)
    rec.start(**values)
    valid = 1.0
    while rec.now < CYCLES:
        choice = rng.random()
        if choice < 0.08:
            valid = float(rng.choice([0.4, 0.8, 1.0, 1.0]))
        elif choice < 0.3:
            values, tau = random_settings(rec, params)
            rec.capture(**values)
        elif choice < 0.33:
            rec.reset(int(rng.integers(1, 4)))
        elif choice < 0.38:
            rec.cycle(status_clear=1, in_valid=1, in_trig=int(rng.random() < 0.5))
        else:
            length = int(rng.integers(20, 120))
            count = int(rng.poisson(length / 80.0)) + 1
            firsts = sorted({int(v) for v in rng.integers(0, length, count)})
            pulses = [(first, float(rng.uniform(0.05, 0.6)) * float(rng.choice([1, -1]))
                       * p.data_max) for first in firsts]
            samples = rec.exponentials(length, pulses, tau * float(rng.choice([1.0, 0.7, 1.4])),
                                       noise=float(rng.choice([0.0, 0.5, 3.0])),
                                       baseline=float(rng.uniform(-0.05, 0.05)) * p.data_max,
                                       allow_clip=True)
            trig = set(firsts) | {int(v) for v in rng.integers(0, length, 2)}
            rec.play(samples, trig=trig, valid=valid)
    rec.idle(6)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["events"] < 20 or summary["captures"] < 8:
        raise ValueError(f"too few events or captures: {summary}")
