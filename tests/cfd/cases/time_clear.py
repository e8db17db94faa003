"""Case time_clear: time_clear while running: in the pins cycle of n-1 (n-1 keeps its stamp from
before the clear, n's is 0), in the cycle of n-1 with c(n) = 0 (time_coarse names n: 0), in
every clock of the divider's latency after a crossing (stamps in flight keep their values), held
high for several clocks (every stamp 0), and at random clocks between CR-RC^4 pulses."""

NAME = "time_clear"
SEED = 3012
MAX_CYCLES = 1600


def build(rec, params):
    rng = rec.rng
    high = rec.level(1000)
    peak = min(1000, params.data_max // 2)
    rec.start(**rec.hand(cross_window=4))
    rec.samples([0] * 6)
    for _ in range(2):
        rec.sample(0)
        rec.sample(high, time_clear=1)
        rec.samples([high // 10] + [0] * 8)
        rec.sample(0)
        rec.sample(peak, time_clear=1)
        rec.samples([2 * peak] + [0] * 8)
    for offset in range(params.fine_w + 4):
        rec.samples([0, high, high // 10])
        rec.samples([0] * offset)
        rec.sample(0, time_clear=1)
        rec.samples([0] * (params.fine_w + 4 - offset))
    for _ in range(2):
        rec.samples([0, high, high // 10, 0, 0], time_clear=1)
    rec.capture(**rec.named())
    rec.samples([0] * 4)
    for _ in range(12):
        amplitude = float(rng.uniform(0.05, 0.9)) * params.data_max
        rec.crrc(amplitude, float(rng.random()), length=int(rng.integers(20, 48)))
        if rng.random() < 0.5:
            rec.cycle(in_valid=0, time_clear=1)
    rec.samples([0] * 20)


def check(rec, params, summary, record):
    del rec, params
    cleared = [crossing for crossing in record["crossings"] if crossing["coarse"] == 0]
    if len(cleared) < 4 or summary["events"] != summary["crossings"]:
        raise ValueError(f"events stamped across a time_clear expected: {summary}")
