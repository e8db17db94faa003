"""Case reset_pulse: rst_n pulses low for a few nanoseconds inside one clock cycle (so played by the
top bench with +reset_pulses), amid samples and swaps: a swap in flight on valid and on empty slots,
one accepted the cycle before, a half-shifted frame with sticky flags set, two pulses in a row; the
host then shifts frames from the first, second or third cycle after the pulse's, so a release one
edge early or late changes the bit count a commit sees."""

import math

import numpy as np

import opah_model as om
import reference as ref

NAME = "reset_pulse"
SEED = 1020
REFERENCE = False
REDUCED = False

# At least this many pulses, this many of them with coef_busy high in the cycle before.
PULSES_MIN = 6
BUSY_PULSES_MIN = 3


def design(params, rng, target):
    while True:
        sos = ref.random_stable_sos(rng, params.sections, max_radius=0.99, min_angle=math.pi / 12)
        try:
            return ref.quantize_sos(params, ref.scale_peak(sos, target))
        except ValueError:
            continue


class Adc:
    """A noisy tone whose valid rate is set by the case; full scale when asked, to saturate."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.valid_rate = 1.0
        self.amplitude = 0.6
        self.phase = 0.0

    def __call__(self):
        full_scale = 1 << (self.params.data_w - 1)
        self.phase += 2.0 * math.pi / 61.0
        value = self.amplitude * full_scale * math.sin(self.phase)
        value += 0.05 * full_scale * self.rng.standard_normal()
        value = int(np.clip(round(value), self.params.data_min, self.params.data_max))
        return {"adc_valid": int(self.rng.random() < self.valid_rate), "adc_data": value,
                "adc_ovr": int(self.rng.random() < 0.03)}


# To the model a pulse is a reset of one cycle of its own, rst_n low in that cycle only. The top
# bench, given +reset_pulses, plays every such one-cycle reset as a pulse inside the next cycle
# instead, after its falling clock edge and before its rising edge, so rst_n is high at every edge.
# The specification (Reset, flush, status) makes the two the same on the pins: the flops clear at
# once, and the release counts from the first edge with rst_n high, the edge that ends the pulse's
# cycle in both; the edge the model spends in reset captures nothing that the pulse does not clear.
# The bench compares the reset values in the middle of the pulse and every output after it with
# the model's: 0 in the pulse's cycle and the two after it, the second of which is the first whose
# pins are captured. Played without +reset_pulses the same vectors are one-cycle resets.
def pulse(rec):
    """The model's one-cycle reset that the bench plays as a pulse; its pins are never driven."""
    rec.cycle(rst_n=0, adc_valid=0)


def build(rec, params, rng):
    sets = [design(params, rng, target) for target in (0.9, 0.6, 0.8, 3.0, 0.7)]
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=full_scale // 8, trig_hysteresis=full_scale // 16)
    adc = Adc(params, rng)
    rec.reset(4)
    rec.wait(3)
    rec.source = adc
    rec.wait(40)

    # 1: a swap in flight on valid samples: the marker in section 1's slot at the pulse. The host
    # shifts the next frame from the cycle of the pulse on, so the two bits before the release
    # are lost and its commit fails.
    rec.load_frame(sets[0], adc_valid=1)
    rec.wait(1)
    pulse(rec)
    rec.load_frame(sets[1], expect=False)
    rec.wait(20)
    rec.load_frame(sets[1])
    rec.wait(80)

    # 2: a swap in flight on empty slots; the host waits out the release exactly and shifts the
    # next frame from the first cycle whose pins are captured: accepted.
    adc.valid_rate = 0.3
    rec.load_frame(sets[2], adc_valid=0)
    rec.wait(2)
    pulse(rec)
    rec.wait(2)
    rec.load_frame(sets[0])
    rec.wait(60)

    # 3: a swap accepted in the cycle before the pulse: its marker has just entered s1. The host
    # starts one cycle too early, so one bit is lost and the commit fails.
    adc.valid_rate = 0.8
    rec.load_frame(sets[1], together=True, adc_valid=1)
    pulse(rec)
    rec.wait(1)
    rec.load_frame(sets[2], expect=False)
    rec.wait(10)
    rec.load_frame(sets[2])
    rec.wait(40)

    # 4: saturating set and full-scale input, sticky flags and coef_error set, a frame half
    # shifted in when the pulse comes; the host shifts the rest and commits: rejected, as the
    # count restarted.
    adc.valid_rate = 1.0
    adc.amplitude = 0.99
    rec.load_frame(sets[3])
    rec.wait_not_busy()
    rec.wait(60)
    rec.commit(expect=False)
    bits = om.frame_bits(params, sets[4])
    half = len(bits) // 2
    rec.shift(bits[:half], rng, gap_rate=0.1)
    pulse(rec)
    rec.shift(bits[half:], rng, gap_rate=0.1)
    rec.commit(expect=False)
    adc.amplitude = 0.6
    rec.wait(20)
    rec.load_frame(sets[4])
    rec.wait(40)

    # 5: two pulses in consecutive cycles with a swap in flight; the second restarts the release.
    rec.load_frame(sets[0], adc_valid=1)
    rec.wait(1)
    pulse(rec)
    rec.wait(1)
    pulse(rec)
    rec.wait(2)
    rec.load_frame(sets[1])
    rec.wait(40)

    # 6: a pulse with samples in flight and no swap, then a flush right after the release.
    pulse(rec)
    rec.wait(2)
    rec.cycle(flush=1)
    rec.wait(40)

    rec.source = None
    rec.drain()
    return None


def check(rec, params):
    """Every one-cycle reset is one of the case's pulses and they met what they are there for."""
    del params
    rows = rec.rows
    resets = [index for index, (line, _) in enumerate(rows) if not line["rst_n"]]
    singles = [index for index in resets
               if 0 < index < len(rows) - 1 and rows[index - 1][0]["rst_n"]
               and rows[index + 1][0]["rst_n"]]
    if len(singles) < PULSES_MIN:
        raise ValueError(f"{len(singles)} one-cycle resets, {PULSES_MIN} wanted")
    before = [rows[index - 1][1] for index in singles]
    busy = sum(out["coef_busy"] for out in before)
    if busy < BUSY_PULSES_MIN:
        raise ValueError(f"{busy} pulses with a swap in flight, {BUSY_PULSES_MIN} wanted")
    if not any(out["sat_sticky"] and out["coef_error"] for out in before):
        raise ValueError("no pulse with sat_sticky and coef_error set")
    if sum(out["out_valid"] for out in before) < 3:
        raise ValueError("fewer than three pulses with samples on the output")
    if rec.counts["accepted"] < 8 or rec.counts["rejected"] < 4:
        raise ValueError(f"too few swaps or rejected commits: {rec.counts}")
