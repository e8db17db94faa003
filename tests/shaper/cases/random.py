"""Case random: random stable filters with random valid patterns on a fixed seed, overrange
samples, discriminator settings of both polarities with hysteresis, flush and rst_n pulses."""

import math

import numpy as np

import reference as ref

NAME = "random"
SEED = 1005
REFERENCE = False
REDUCED = True

SEGMENTS = 6
SEGMENT_CYCLES = 1200


def design(params, rng):
    target = float(rng.choice([0.5, 0.9, 1.5, 3.0]))  # above 1: saturation is possible
    while True:
        sos = ref.random_stable_sos(rng, params.sections, max_radius=0.995, min_angle=math.pi / 16)
        try:
            return ref.quantize_sos(params, ref.scale_peak(sos, target))
        except ValueError:
            continue


class RandomAdc:
    """Random samples, bursts of pulses, overrange flags and a valid probability that changes."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.valid_rate = 1.0

    def __call__(self):
        params = self.params
        rng = self.rng
        kind = rng.random()
        if kind < 0.03:
            value = int(rng.choice([params.data_min, params.data_max]))
        elif kind < 0.5:
            value = int(rng.integers(params.data_min, params.data_max + 1))
        else:
            value = int(rng.integers(params.data_min, params.data_max + 1)) // 16
        return {"adc_valid": int(rng.random() < self.valid_rate), "adc_data": value,
                "adc_ovr": int(rng.random() < 0.04 or abs(value) >= params.data_max)}


def random_settings(rec, params, rng):
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=int(rng.integers(-full_scale // 2, full_scale // 2)),
                 trig_hysteresis=int(rng.integers(0, full_scale // 4)),
                 trig_negative=int(rng.integers(0, 2)))


def build(rec, params, rng):
    adc = RandomAdc(params, rng)
    rec.reset(4)
    rec.wait(3)
    rec.source = adc
    for segment in range(SEGMENTS):
        random_settings(rec, params, rng)
        adc.valid_rate = float(rng.choice([0.3, 0.7, 0.95, 1.0]))
        if segment != 2:  # one segment runs on the passthrough set left by the reset
            # Segment 0 flushes in the commit's own clock, segment 3 with the marker in flight.
            rec.load_frame(design(params, rng), together=bool(rng.random() < 0.5), rng=rng,
                           gap_rate=float(rng.choice([0.0, 0.1])), flush=int(segment == 0))
            if segment == 3:
                rec.wait(params.sections - 1)
                rec.cycle(flush=1)
        start = len(rec.rows)
        while len(rec.rows) - start < SEGMENT_CYCLES:
            event = rng.random()
            if event < 0.01:
                rec.cycle(flush=1)
            elif event < 0.012:
                rec.cycle(status_clear=1)
            elif event < 0.013:
                random_settings(rec, params, rng)
                rec.cycle()
            elif event < 0.02:
                adc.valid_rate = float(rng.choice([0.0, 0.3, 0.7, 1.0]))
                rec.cycle()
            else:
                rec.cycle()
        if segment in (1, 4):
            # Reset in operation: asserted mid-stream, then released with samples on the pins.
            rec.cycle(rst_n=0)
            rec.wait(int(rng.integers(1, 4)), rst_n=0)
            rec.wait(3)  # the host waits out the reset synchronizer before loading
    rec.source = None
    rec.drain()
    return None


def check(rec, params):
    del params
    if rec.counts["flush"] < 10 or rec.counts["reset"] < 2 or rec.counts["accepted"] < 5:
        raise ValueError(f"random case too tame: {rec.counts}")
    if not any(line["trig_negative"] and out["trig_pulse"] for line, out in rec.rows):
        raise ValueError("no trigger with negative polarity")
