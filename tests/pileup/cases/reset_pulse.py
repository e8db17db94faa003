"""Case reset_pulse: reset pulses that start and end between two rising edges of clk (rst_n high
at every rising edge), amid trigger trains: with a trigger pending at every distance 1 .. POST + 4
before the pulse (PRE 2, POST 5: every decision not yet on the pins is lost; the counters,
config_error and the time base clear at once), during a veto hold-off (the first trigger after
the release is live), with a counters_clear in flight, after a clamped capture (config_error
cleared by the pulse), and with triggers in the pulse's cycle and the one after it (never
registered). The block leaves reset two edges after rst_n rose: the trigger on the second cycle
after the pulse is the first registered (its decision at r + 5 + POST, stamp 0), and trains
follow."""

NAME = "reset_pulse"
SEED = 4019
MAX_CYCLES = 1500


def build(rec, params):
    rec.windows(2, 5, holdoff=6)
    rec.start()
    post = rec.win(5)

    def pulse():
        recent = rec.rows[-(rec.post_now + 4):]
        if not any(line["in_trig"] and events["active"] for line, _, events in recent):
            raise ValueError("no trigger pending in the reset pulse's cycle")
        rec.reset_pulse(in_trig=1)
        rec.trig()                      # the release clock: not registered
        rec.trig()                      # the first registered clock

    for distance in range(1, post + 5):
        rec.idle(8)
        rec.train((0, 1, 4))
        rec.idle(distance - 1)
        pulse()
        rec.drain()
        rec.train((0, 3, 4, 9))
        rec.drain()
    # A pulse during a hold-off, with triggers pending.
    rec.train((0, 2))
    rec.cycle(veto=1, in_trig=1)
    rec.idle(1)
    pulse()
    rec.train((0, 3))
    rec.drain()
    # A pulse with a counters_clear in flight.
    rec.train((0, 1, 6))
    rec.cycle(counters_clear=1, in_trig=1)
    pulse()
    rec.train((0, 1, 7))
    rec.drain()
    # A clamped capture, then a pulse that clears config_error.
    rec.settings(pre_window=params.window_max + 1)
    rec.flush()
    rec.windows(2, 5)
    rec.train((0, 2, 3))
    pulse()
    rec.train((0, 4))
    rec.drain()


def check(rec, params, summary, record):
    del params, record
    if summary["dropped_reset"] < 15 or summary["config_error_rises"] != 1 \
            or rec.rows[-1][1]["config_error"] or summary["decided"] < 40:
        raise ValueError(f"decisions lost to reset pulses and decisions after them expected: "
                         f"{summary}")
