"""Case reset_pulse: reset pulses that start and end between two rising edges of clk (rst_n high
at every rising edge), amid pulses and crossings: with divisions in flight 2 .. FINE_W + 1 clocks
after the crossing sample's cycle (their time events are lost), with the window armed, and with
samples on the pins in the pulse's cycle and the one after it (never registered). The block
leaves reset two edges after rst_n rose: the pins of the second cycle after the pulse are the
first registered and captured, and pulses and crossings follow."""

import opah_cfd_model as om

NAME = "reset_pulse"
SEED = 3019
MAX_CYCLES = 900


def build(rec, params):
    rng = rec.rng
    high = rec.level(1000)

    def traffic():
        # A crossing whose time event completes, then CR-RC pulses.
        rec.samples([0, high, high // 10] + [0] * (params.fine_w + 4))
        for _ in range(2):
            rec.crrc(float(rng.uniform(0.2, 0.9)) * params.data_max, float(rng.random()),
                     length=24)

    def pulse(busy):
        if not busy(rec.block):
            raise ValueError("the block is not busy in the reset pulse's cycle")
        rec.reset_pulse(in_valid=1, in_data=high)
        # The cycle after the pulse: the synchronizer's release, its sample not registered; the
        # next is the first registered.
        rec.sample(high)

    def dividing(block):
        return any(entry is not None for entry in block.divider)

    def armed(block):
        return block.state == om.ARMED

    rec.start(**rec.hand())
    rec.samples([0] * 4)
    traffic()
    for offset in (2, 3, params.fine_w // 2 + 2, params.fine_w + 1):
        rec.samples([0, high, high // 10] + [0] * offset)
        pulse(dividing)
        rec.samples([0] * 3)
        traffic()
    # Armed: the arming sample, then clocks without a sample (the window waits), then the pulse.
    rec.samples([0, high])
    rec.idle(3)
    pulse(armed)
    rec.samples([0] * 3)
    traffic()
    rec.samples([0] * (params.fine_w + 8))


def check(rec, params, summary, record):
    del rec, record
    if summary["events_lost"] < 3 or summary["armed_cut"] < 1 or summary["events"] < 6:
        raise ValueError(f"lost events, an armed pulse cut and later events expected: {summary}")
