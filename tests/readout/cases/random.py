"""Case random: random operation on a fixed seed: settings (out of range too) taken at flushes,
valid density, trigger rate (from none to bursts on nearly every sample), out_ready density
(from held low to held high), flush, status_clear and time_clear pulses and short resets."""

NAME = "random"
SEED = 2017
MAX_CYCLES = 6000
CYCLES = 4200


def build(rec, params):
    rng = rec.rng
    limit = 1 << params.setting_w
    valid = 0.9
    trig_rate = 0.01
    rec.settings(int(rng.integers(0, params.pre_max + 1)),
                 int(rng.integers(0, params.post_max // 8 + 2)))
    rec.reset(3)
    while len(rec.rows) < CYCLES:
        choice = rng.random()
        if choice < 0.08:
            valid = float(rng.choice([0.3, 0.8, 1.0]))
        elif choice < 0.16:
            trig_rate = float(rng.choice([0.0, 0.005, 0.01, 0.02, 0.05]))
        elif choice < 0.26:
            rec.ready = float(rng.choice([0.0, 0.1, 0.5, 0.9, 1.0]))
        elif choice < 0.29:
            rec.flush(in_valid=int(rng.random() < valid), in_trig=int(rng.random() < 0.5))
        elif choice < 0.30:
            rec.reset(int(rng.integers(1, 4)))
        elif choice < 0.34:
            rec.cycle(status_clear=1, in_valid=1, in_trig=int(rng.random() < 0.5))
        elif choice < 0.36:
            rec.cycle(time_clear=1, in_valid=1)
        elif choice < 0.38:
            # A burst: triggers on most samples for a few clocks.
            count = int(rng.integers(1, 12))
            rec.samples(count, trig=[offset for offset in range(count) if rng.random() < 0.7])
        elif choice < 0.42:
            if rng.random() < 0.1:
                rec.settings(int(rng.integers(0, limit)), int(rng.integers(0, limit)))
            else:
                rec.settings(int(rng.integers(0, params.pre_max + 1)),
                             int(rng.integers(0, params.post_max // 8 + 2)))
            if rng.random() < 0.7:
                rec.flush(in_valid=int(rng.random() < valid))
        else:
            count = int(rng.integers(1, 150))
            trig = [offset for offset in range(count) if rng.random() < trig_rate]
            rec.samples(count, trig=trig, valid=valid)
    rec.samples(params.pre_max + params.post_max + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec, params, record
    if summary["read"] < 10:
        raise ValueError(f"too few events read: {summary}")
