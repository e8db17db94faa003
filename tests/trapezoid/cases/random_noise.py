"""Case random_noise: full-range noise with full-scale bursts through random settings over the
whole range (any k, m and decay word, any shift, out-of-range values), random valid density,
random triggers and orphans, flushes, flushes held, status_clear and resets."""

NAME = "random_noise"
SEED = 3016
MAX_CYCLES = 6000
CYCLES = 4200


def build(rec, params):
    p = params
    rng = rec.rng
    widths = {"rise": p.rise_pin_w, "flat": p.flat_pin_w, "decay": p.decay_w,
              "trap_shift": p.shift_pin_w, "energy_shift": p.shift_pin_w,
              "peak_delay": p.peak_pin_w}

    def random_settings():
        values = {name: int(rng.integers(0, 1 << width)) for name, width in widths.items()}
        if rng.random() < 0.7:
            values["rise"] = int(rng.integers(1, min(p.rise_max, 64) + 1))
            values["flat"] = int(rng.integers(0, min(p.flat_max, 64) + 1))
            values["peak_delay"] = int(rng.integers(0, 2 * values["rise"] + values["flat"] + 2))
            for name in ("trap_shift", "energy_shift"):
                values[name] = int(rng.integers(0, 2 * p.data_w + 1))
        return values

    rec.start(**random_settings())
    valid = 0.9
    trig_rate = 0.05
    while rec.now < CYCLES:
        choice = rng.random()
        if choice < 0.06:
            valid = float(rng.choice([0.1, 0.6, 1.0]))
        elif choice < 0.12:
            trig_rate = float(rng.choice([0.0, 0.02, 0.3, 0.9]))
        elif choice < 0.24:
            rec.settings(**random_settings())
            for _ in range(int(rng.choice([1, 1, 1, 3]))):
                rec.flush(in_valid=int(rng.random() < valid), in_trig=int(rng.random() < 0.3))
        elif choice < 0.26:
            rec.settings(**random_settings())
            rec.reset(int(rng.integers(1, 3)))
        elif choice < 0.3:
            rec.cycle(status_clear=1, in_valid=int(rng.random() < valid),
                      in_trig=int(rng.random() < 0.5))
        else:
            for _ in range(int(rng.integers(1, 90))):
                has = rng.random() < valid
                rec.cycle(in_valid=int(has), in_trig=int(rng.random() < trig_rate),
                          in_data=rec.noise(1, full_scale_rate=0.2)[0])
    rec.idle(6)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["events"] < 20 or summary["trap_sat"] < 10 or summary["clamps"] < 3:
        raise ValueError(f"expected events, saturation and clamps: {summary}")
