"""Case swap_toggle: coefficient frames shifted in as a host would while adc_valid toggles; commits
landing on valid and on empty slots, with the last bit and on their own; a second frame shifted in
right after coef_busy falls; the readback on coef_sdo is in the vectors."""

import math

import numpy as np

import reference as ref

NAME = "swap_toggle"
SEED = 1004
REDUCED = True
REFERENCE = False


def design(params, rng, target):
    while True:
        sos = ref.random_stable_sos(rng, params.sections, max_radius=0.99, min_angle=math.pi / 12)
        try:
            return ref.quantize_sos(params, ref.scale_peak(sos, target))
        except ValueError:
            continue


class Toggling:
    """An ADC stream whose valid pattern changes every few hundred cycles."""

    PATTERNS = ((1, 0), (1, 1, 0), (0, 0, 1), (1, 0, 0, 1, 1, 0))

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.index = 0
        self.pattern = self.PATTERNS[0]
        self.phase = 0.0

    def __call__(self):
        if self.index % 300 == 0:
            self.pattern = self.PATTERNS[(self.index // 300) % len(self.PATTERNS)]
        valid = self.pattern[self.index % len(self.pattern)]
        self.index += 1
        self.phase += 2.0 * math.pi / 97.0
        full_scale = 1 << (self.params.data_w - 1)
        noise = 0.1 * full_scale * self.rng.standard_normal()
        value = 0.6 * full_scale * math.sin(self.phase) + noise
        value = int(np.clip(round(value), self.params.data_min, self.params.data_max))
        return {"adc_valid": valid, "adc_data": value, "adc_ovr": int(self.rng.random() < 0.02)}


def build(rec, params, rng):
    sets = [design(params, rng, target) for target in (0.9, 0.7, 0.5, 0.8)]
    full_scale = 1 << (params.data_w - 1)
    rec.settings(trig_threshold=full_scale // 8, trig_hysteresis=full_scale // 16)
    rec.reset(4)
    rec.wait(3)
    rec.source = Toggling(params, rng)
    rec.wait(40)
    # 1: commit on its own clock, on a valid slot.
    rec.load_frame(sets[0], adc_valid=1)
    rec.wait(60)
    # 2: host pauses mid-frame, commit with the last bit, on an empty slot.
    rec.load_frame(sets[1], together=True, rng=rng, gap_rate=0.2, adc_valid=0)
    # 3: shifted in from the first cycle coef_busy is low, commit on an empty slot.
    rec.wait_not_busy()
    rec.load_frame(sets[2], adc_valid=0)
    # 4: again right after busy falls, with the last bit, on a valid slot.
    rec.wait_not_busy()
    rec.load_frame(sets[3], together=True, adc_valid=1)
    # 5: the first set back, so its readback shows set 4; valid slots around an empty marker.
    rec.wait_not_busy()
    rec.wait(30)
    rec.load_frame(sets[0], adc_valid=0)
    rec.wait(200)
    rec.source = None
    rec.drain()
    return None


def check(rec, params):
    commits = rec.accepted_cycles
    if len(commits) != 5:
        raise ValueError(f"{len(commits)} swaps accepted, 5 expected")
    landed = [rec.rows[cycle][0]["adc_valid"] for cycle in commits]
    if landed != [1, 0, 0, 1, 0]:
        raise ValueError(f"markers landed on valid pattern {landed}")
    # The second and third swaps are as close as a frame allows: shifting starts as busy falls.
    if commits[2] - commits[1] != params.sections + params.frame_bits + 1:
        raise ValueError("third frame did not start right after busy fell")
