"""Case flush: a flush in WAIT, in READY and while ARMED (the pulse is dropped, not missed); a
flush in the clock after a crossing sample (its cfd_trig comes 2 clocks after the flush, its time
event follows); flushes 0 .. FINE_W + 2 clocks after a crossing, with divisions in flight; a
flush on the crossing sample itself (discarded: no crossing); a flush held high for four clocks
with samples and new settings on the pins (the last clock's are captured); the delay register
restarting at zero (D 3 after large samples)."""

NAME = "flush"
SEED = 3010
MAX_CYCLES = 1200


def build(rec, params):
    rng = rec.rng
    high = rec.level(1000)
    rec.start(**rec.hand(cross_window=8))
    rec.flush(in_valid=1)           # WAIT
    rec.samples([0] * 3)
    rec.flush()                     # READY
    rec.samples([0, 0])
    rec.samples([0, high])
    rec.flush(in_valid=1)           # ARMED: dropped
    rec.samples([high // 10, 0, 0])
    rec.samples([0, high, high // 10])
    rec.flush(in_valid=1)           # the clock after the crossing sample
    rec.samples([0] * 3)
    for offset in range(params.fine_w + 3):
        rec.samples([0, high, high // 10] + [0] * offset)
        rec.flush(in_valid=int(rng.integers(0, 2)))
    rec.samples([0, high])
    rec.flush(in_valid=1, in_data=high // 10)   # the crossing sample itself
    rec.samples([0] * 4)
    for index in range(4):
        rec.settings(cfd_delay=index + 1, cross_window=index + 2)
        rec.flush(in_valid=1)
    rec.settings(cfd_delay=0, cross_window=0)   # not captured
    rec.samples([0, high, high, high // 10] + [0] * 4)
    rec.capture(**rec.named())
    rec.samples([params.data_max] * 6)
    rec.capture()
    for _ in range(3):
        rec.crrc(float(rng.uniform(0.05, 0.9)) * params.data_max, float(rng.random()))
    rec.crrc(0.5 * params.data_max, float(rng.random()), length=14)
    rec.flush()
    rec.samples([0] * 30)


def check(rec, params, summary, record):
    del rec, params, record
    if summary["armed_flushed"] < 2 or summary["events"] != summary["trigs"] \
            or summary["flushed"] < 8 or summary["config_error_rises"]:
        raise ValueError(f"flushes while armed and events through flushes expected: {summary}")
