"""Case random_stress: random operation tuned to overload the buffer on a fixed seed: trigger
rates up to nearly every sample, out_ready often low or held low, so (at the reduced set) the
ring fills, the FIFO fills, samples are lost and triggers dropped, with flushes, short resets,
status_clear and time_clear in between, and out-of-range settings now and then."""

NAME = "random_stress"
SEED = 2020
MAX_CYCLES = 6000
CYCLES = 4500


def build(rec, params):
    rng = rec.rng
    limit = 1 << params.setting_w
    valid = 1.0
    trig_rate = 0.05
    rec.settings(params.pre_max // 2, params.post_max // 4)
    rec.reset(3)
    while len(rec.rows) < CYCLES:
        choice = rng.random()
        if choice < 0.1:
            valid = float(rng.choice([0.5, 0.9, 1.0]))
        elif choice < 0.2:
            trig_rate = float(rng.choice([0.002, 0.02, 0.1, 0.3, 0.9]))
        elif choice < 0.32:
            rec.ready = float(rng.choice([0.0, 0.0, 0.05, 0.3, 0.7, 1.0]))
        elif choice < 0.35:
            rec.flush(in_valid=int(rng.random() < valid), in_trig=int(rng.random() < 0.5))
        elif choice < 0.36:
            rec.reset(int(rng.integers(1, 4)))
        elif choice < 0.40:
            rec.cycle(status_clear=1, in_valid=int(rng.random() < valid),
                      in_trig=int(rng.random() < 0.5))
        elif choice < 0.42:
            rec.cycle(time_clear=1, in_valid=1)
        elif choice < 0.46:
            if rng.random() < 0.15:
                rec.settings(int(rng.integers(0, limit)), int(rng.integers(0, limit)))
            else:
                rec.settings(int(rng.integers(0, params.pre_max + 1)),
                             int(rng.integers(0, params.post_max + 1)))
            if rng.random() < 0.5:
                rec.flush()
        else:
            count = int(rng.integers(1, 200))
            trig = [offset for offset in range(count) if rng.random() < trig_rate]
            rec.samples(count, trig=trig, valid=valid)
    rec.samples(params.pre_max + params.post_max + 2)
    rec.drain()


def check(rec, params, summary, record):
    del rec, record
    # At the default ring the random stalls are too short to fill 2,048 samples (the
    # ready_stall case does that); the reduced set must overflow.
    overloaded = summary["dropped"] and summary["lost"]
    if summary["read"] < 5 or (params.buf_samples <= 256 and not overloaded):
        raise ValueError(f"expected drops, lost samples and events read: {summary}")
