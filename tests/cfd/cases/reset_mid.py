"""Case reset_mid: the earliest cfd_trig after release (a sample below L in r+1, the arming
sample in r+2, the crossing in r+3: cfd_trig in r+6); reset while ARMED; reset 0 .. FINE_W + 3
clocks after a crossing sample, with divisions in flight (their time events are lost, the only
cfd_trig without its event); one-clock reset pulses; reset in a flush clock; samples on the pins
during reset and the release clocks (never registered)."""

NAME = "reset_mid"
SEED = 3011
MAX_CYCLES = 1200


def build(rec, params):
    rng = rec.rng
    high = rec.level(1000)
    settings = rec.hand(cfd_delay=0, cross_window=4)
    rec.start(**settings)
    rec.samples([0, high, high // 10] + [0] * 20)
    rec.samples([0, high])
    rec.reset(2)
    rec.idle(2)
    rec.samples([0] * 3)
    for offset in range(params.fine_w + 4):
        rec.samples([0, high, high // 10] + [0] * offset)
        rec.reset(int(rng.integers(1, 3)))
        for _ in range(2):
            rec.sample(high)        # release clocks: not registered
    rec.samples([0] * 4)
    rec.flush(in_valid=1)
    rec.reset(1, flush=1)
    rec.cycle(rst_n=0, in_valid=1, in_data=high)
    rec.idle(2)
    for _ in range(3):
        rec.crrc(float(rng.uniform(0.1, 0.9)) * params.data_max, float(rng.random()))
    rec.samples([0] * 20)


def check(rec, params, summary, record):
    del rec, record
    outs = summary
    if outs["events_lost"] < 4 or outs["armed_cut"] < 1 or outs["in_reset"] < 2 * params.fine_w:
        raise ValueError(f"lost events and pulses cut by reset expected: {summary}")
