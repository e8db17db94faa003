"""Case bad_frames: commits with 0, FRAME_BITS-1, FRAME_BITS+1 and far too many bits, loads and
commits while busy, load and commit in one clock, reset mid-frame, status_clear racing an error.
Samples keep flowing so an ignored commit visibly leaves the active set alone."""

import math

import reference as ref
import opah_model as om

NAME = "bad_frames"
SEED = 1006
REFERENCE = False
REDUCED = True


def design(params, rng):
    while True:
        sos = ref.random_stable_sos(rng, params.sections, max_radius=0.98, min_angle=math.pi / 8)
        try:
            return ref.quantize_sos(params, ref.scale_peak(sos, 0.8))
        except ValueError:
            continue


class HalfRate:
    def __init__(self, params, rng):
        self.params = params
        self.rng = rng

    def __call__(self):
        value = int(self.rng.integers(self.params.data_min, self.params.data_max + 1)) // 2
        return {"adc_valid": int(self.rng.random() < 0.5), "adc_data": value, "adc_ovr": 0}


def build(rec, params, rng):
    first, second, third = (design(params, rng) for _ in range(3))
    bits = om.frame_bits(params, second)
    rec.reset(4)
    rec.wait(3)
    rec.source = HalfRate(params, rng)
    rec.load_frame(first)
    rec.wait(20)
    # Wrong counts: each ignored, coef_error set, cleared before the next.
    rec.commit(expect=False)
    rec.wait(10)
    rec.cycle(status_clear=1)
    rec.shift(bits[:-1])
    rec.commit(expect=False)
    rec.wait(10)
    rec.cycle(status_clear=1)
    rec.shift(bits + [1])
    rec.commit(expect=False)
    rec.cycle(status_clear=1)
    rec.shift(bits * 2 + [0] * 7)
    # Far too many bits, the commit racing a status_clear: the error wins.
    rec.commit(expect=False, status_clear=1)
    rec.wait(50)
    rec.cycle(status_clear=1)
    # One bit too many with the commit's own bit.
    rec.shift(bits)
    rec.cycle(coef_load=1, coef_data=1, coef_commit=1)
    rec.check_commit(False)
    rec.cycle(status_clear=1)
    # Exactly FRAME_BITS with the commit's own bit: accepted; then a load and a commit while busy.
    rec.load_frame(second, together=True)
    rec.cycle(coef_load=1, coef_data=1)
    rec.cycle(coef_commit=1)
    rec.wait_not_busy()
    rec.wait(5)
    rec.cycle(status_clear=1)
    # That frame was marked bad: a complete frame after it still fails.
    rec.load_frame(third, expect=False)
    rec.wait(20)
    # Load and commit in the same busy clock, right after an accepted commit.
    rec.load_frame(third)
    rec.cycle(coef_load=1, coef_data=0, coef_commit=1)
    rec.check_commit(False)
    rec.wait_not_busy()
    rec.cycle(status_clear=1)
    # Reset mid-frame: the counter restarts, the set returns to passthrough.
    rec.shift(om.frame_bits(params, first)[:params.frame_bits // 2])
    rec.cycle(rst_n=0)
    rec.wait(2, rst_n=0)
    rec.wait(4)
    rec.load_frame(first)
    rec.wait(100)
    rec.source = None
    rec.drain()
    return None


def check(rec, params):
    del params
    if rec.counts["accepted"] != 4 or rec.counts["rejected"] != 6 or rec.counts["refused"] < 3:
        raise ValueError(f"bad_frames counts {rec.counts}")
