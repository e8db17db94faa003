"""Case coef_extremes: every coefficient word of every section at the Q2.24 extremes, -4 and just
under +4, swapped in by turns so every coefficient bit moves both ways twice; with them the cascade
rings between both rails in every section. The discriminator settings swing between their range
ends with each swap, and a reset in operation ends the case and restores passthrough."""

NAME = "coef_extremes"
SEED = 1008
REFERENCE = False
REDUCED = False

# Most negative and most positive word, in that order, then again: each bit of a word rises and
# falls twice, the reset at the end giving the second fall of the bits that -4 leaves clear.
SWAP_ORDER = ("min", "max", "min", "max")
RESET_CYCLES = 3
REST_CYCLES = 40


def extreme_sets(params, which):
    word = params.coef_min if which == "min" else params.coef_max
    return [(word,) * 5] * params.sections


def settings_ends(params, high):
    """Threshold at one range end, hysteresis at the other, polarity flipped with them."""
    if high:
        return {"trig_threshold": params.data_max, "trig_hysteresis": 0, "trig_negative": 0}
    return {"trig_threshold": params.data_min, "trig_hysteresis": (1 << params.data_w) - 1,
            "trig_negative": 1}


class RailAdc:
    """Full-scale samples of both signs mixed with random ones, a few empty slots; records which
    rails each section's y register reached in the model."""

    def __init__(self, params, rng, block):
        self.params = params
        self.rng = rng
        self.block = block
        self.rails = [set() for _ in range(params.sections)]

    def __call__(self):
        params = self.params
        for index, section in enumerate(self.block.sections):
            if section.y1 in (params.y_min, params.y_max):
                self.rails[index].add(section.y1)
        kind = self.rng.random()
        if kind < 0.4:
            value = int(self.rng.choice([params.data_min, params.data_max]))
        else:
            value = int(self.rng.integers(params.data_min, params.data_max + 1))
        return {"adc_valid": int(self.rng.random() < 0.9), "adc_data": value,
                "adc_ovr": int(value in (params.data_min, params.data_max))}


def build(rec, params, rng):
    rec.settings(**settings_ends(params, True))
    rec.reset(4)
    rec.wait(3)
    adc = RailAdc(params, rng, rec.block)
    rec.source = adc
    rec.wait(10)
    high = True
    for which in SWAP_ORDER:
        rec.wait_not_busy()
        rec.load_frame(extreme_sets(params, which))
        high = not high
        rec.settings(**settings_ends(params, high))
    rec.wait_not_busy()
    rec.wait(REST_CYCLES)
    rec.cycle(status_clear=1)
    rec.wait(REST_CYCLES)
    rec.wait(RESET_CYCLES, rst_n=0)
    rec.wait(REST_CYCLES)
    rec.source = None
    rec.drain()
    rec.rails = adc.rails
    return None


def check(rec, params):
    if rec.counts["accepted"] != len(SWAP_ORDER) or rec.counts["rejected"] or rec.counts["refused"]:
        raise ValueError(f"coef_extremes counts {rec.counts}")
    for index, rails in enumerate(rec.rails):
        if rails != {params.y_min, params.y_max}:
            raise ValueError(f"section {index} did not reach both rails")
    outputs = {out["out_data"] for _, out in rec.rows if out["out_valid"]}
    if params.data_max not in outputs or params.data_min not in outputs:
        raise ValueError("the output did not reach both range ends")
    if not any(out["trig_pulse"] for _, out in rec.rows):
        raise ValueError("no trigger")
