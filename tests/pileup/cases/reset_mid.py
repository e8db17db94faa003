"""Case reset_mid: reset with a trigger pending at every distance 1 .. POST + 6 before it
(PRE 2, POST 5: every decision not yet on the pins is lost; the counters, config_error and the
time base clear at once); reset during a hold-off (the first trigger after release is live);
one-clock reset pulses back to back; triggers in reset and in the two release clocks (never
registered) and on the first registered clock (its decision at r + 5 + POST, stamp 0); a reset
on a flush clock; a clamped capture before a reset (config_error cleared by it)."""

NAME = "reset_mid"
SEED = 4013
MAX_CYCLES = 2500


def build(rec, params):
    rec.windows(2, 5, holdoff=6)
    rec.reset(3)
    rec.idle(2)
    post = rec.win(5)
    rng = rec.rng
    for distance in range(1, post + 7):
        rec.idle(8)
        rec.train((0, 1, 4))
        rec.idle(distance - 1)
        rec.reset(int(rng.integers(1, 3)))
        rec.idle(2, in_trig=1)          # release clocks: not registered
        rec.trig()                      # the first registered clock
        rec.drain()
    # Reset during a hold-off.
    rec.cycle(veto=1)
    rec.idle(2)
    rec.reset(1)
    rec.idle(2)
    rec.train((0, 3))
    rec.drain()
    # One-clock pulses back to back, triggers under them.
    for _ in range(4):
        rec.cycle(rst_n=0, in_trig=1)
        rec.idle(2)
        rec.train((0, 1))
    rec.drain()
    # A reset on a flush clock, then a clamped capture cleared by a reset.
    rec.trig()
    rec.reset(1, flush=1, in_trig=1)
    rec.idle(2)
    rec.drain()
    rec.settings(post_window=params.window_max + 1)
    rec.flush()
    rec.drain()
    rec.reset(2)
    rec.windows(2, 5)
    rec.idle(2)
    rec.train((0, 6, 7))
    rec.drain()


def check(rec, params, summary, record):
    del params, record
    if summary["dropped_reset"] < 15 or summary["config_error_rises"] != 1 \
            or rec.rows[-1][1]["config_error"]:
        raise ValueError(f"decisions lost to resets expected: {summary}")
