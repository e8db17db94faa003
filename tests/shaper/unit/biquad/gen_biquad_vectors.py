"""Per-cycle vectors for the opah_biquad unit bench, expected values from the model's Section.

One line per clock cycle, hexadecimal fields (signed ones as two's complement at their width):
  check rst_n flush in_valid in_swap in_ovr in_sat in_data b0 b1 b2 a1 a2
  out_valid out_swap out_ovr out_sat out_data sat_set
The first 13 are driven in the cycle (rst_n a quarter cycle after the edge, the others just after
it); the last 6 are expected just before the next edge. check 0 marks the cycles before the first
reset, where the state is random by design. The file ends with '# end <cycles>'.
"""

import argparse
import math
import os
import random
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
import opah_model as model  # noqa: E402


class Stream:
    """Builds the cycle list and runs the model beside it."""

    def __init__(self, params, input_frac_w, rng):
        self.params = params
        self.input_frac_w = input_frac_w
        self.align = params.guard_w - input_frac_w
        self.rng = rng
        self.section = model.Section(params, input_frac_w)
        self.lines = []
        self.stats = {"cycles": 0, "samples": 0, "clamp_high": 0, "clamp_low": 0,
                      "swap_valid": 0, "swap_empty": 0, "flush": 0, "reset": 0}
        # the set the bench treats as the next shadow contents for a swap
        self.active = params.passthrough()

    # --- stimulus values --------------------------------------------------------------------

    def garbage_coefs(self):
        """Shadow contents outside a swap cycle: the loader's chain may be shifting."""
        p = self.params
        return tuple(self.rng.randint(p.coef_min, p.coef_max) for _ in range(5))

    def garbage_data(self):
        p = self.params
        return self.rng.randint(-(1 << (p.sample_w - 1)), (1 << (p.sample_w - 1)) - 1)

    def sample_word(self, value):
        """A sample of the section's input form, as the slot's data word.

        value is in output LSBs (float); section 0 gets a DATA_W integer with zero fraction
        bits, later sections the internal format with GUARD_W fraction bits."""
        p = self.params
        if self.input_frac_w == 0:
            integer = max(p.data_min, min(p.data_max, int(round(value))))
            word = integer << p.guard_w
            # one sample in eight carries fraction bits that section 0 must ignore
            if self.rng.random() < 0.125:
                word |= self.rng.randint(0, (1 << p.guard_w) - 1)
            return word
        word = int(round(value * (1 << p.guard_w)))
        # later sections see section outputs, within [Y_MIN, Y_MAX]; one in 64 the full word range
        if self.rng.random() < 1 / 64:
            return self.rng.choice([p.y_max + self.rng.randint(1, (1 << p.guard_w) - 1),
                                    (1 << (p.sample_w - 1)) - 1, -(1 << (p.sample_w - 1))])
        return max(p.y_min, min(p.y_max, word))

    def random_value(self, kind, index, amplitude):
        full = (1 << (self.params.data_w - 1))
        if kind == "noise":
            return self.rng.uniform(-amplitude, amplitude) * full
        if kind == "sine":
            return amplitude * full * math.sin(2 * math.pi * index / 37.0) \
                + self.rng.uniform(-0.02, 0.02) * full
        if kind == "step":
            return amplitude * full if (index // 64) % 2 == 0 else -amplitude * full
        if kind == "impulse":
            return amplitude * full if index % 97 == 0 else 0.0
        if kind == "fullscale":
            return self.rng.choice([-full, full - 1, 0, -full + 1])
        raise ValueError(kind)

    # --- one cycle ----------------------------------------------------------------------------

    def cycle(self, valid=0, value=None, swap=0, coefs=None, flush=0, rst_n=1, check=1, ovr=None,
              sat=None, data=None):
        p = self.params
        if data is None:
            data = self.sample_word(value) if valid else self.garbage_data()
        if ovr is None:
            ovr = self.rng.random() < 0.1
        if sat is None:
            sat = self.rng.random() < 0.1
        if swap:
            if coefs is None:
                raise ValueError("a swap cycle needs its new set")
            shadow = coefs
        else:
            shadow = coefs if coefs is not None else self.garbage_coefs()
        slot = model.Slot(valid, swap, ovr, sat, model.to_signed(data, p.sample_w))
        if not check:
            # before the first reset the section's state is random; the model is not stepped
            out = model.Slot()
            sat_set = 0
        elif not rst_n:
            self.section.reset()
            _, sat_set = self.section.step(slot, shadow, flush)
            self.section.reset()
            out = model.Slot()
            self.stats["reset"] += 1
        else:
            out = self.section.out
            _, sat_set = self.section.step(slot, shadow, flush)
            if valid and not flush:
                self.stats["samples"] += 1
            if swap:
                self.stats["swap_valid" if valid else "swap_empty"] += 1
                self.active = model.normalize_coefs(p, shadow)
            if flush:
                self.stats["flush"] += 1
        if check and rst_n and sat_set:
            # the clamp side of this sample shows on the outgoing slot one clock later
            y = self.section.y1
            self.stats["clamp_high" if y == p.y_max else "clamp_low"] += 1
        self.stats["cycles"] += 1
        words = [int(check), int(rst_n), int(flush), slot.valid, slot.swap, slot.ovr, slot.sat,
                 model.to_unsigned(slot.data, p.sample_w)]
        words += [model.to_unsigned(word, p.coef_w) for word in model.normalize_coefs(p, shadow)]
        words += [out.valid, out.swap, out.ovr, out.sat, model.to_unsigned(out.data, p.sample_w),
                  int(sat_set)]
        self.lines.append(" ".join("%x" % word for word in words))

    # --- patterns -----------------------------------------------------------------------------

    def run(self, cycles, p_valid=1.0, kind="noise", amplitude=0.5, gap=None):
        """cycles clocks of samples; gap = (probability, min, max) inserts long empty runs."""
        index = 0
        remaining = cycles
        while remaining > 0:
            if gap and self.rng.random() < gap[0]:
                for _ in range(min(remaining, self.rng.randint(gap[1], gap[2]))):
                    self.cycle(valid=0)
                    remaining -= 1
                continue
            valid = self.rng.random() < p_valid
            self.cycle(valid=valid, value=self.random_value(kind, index, amplitude))
            index += valid
            remaining -= 1

    def swap(self, coefs, valid=None, value=0.0, flush=0):
        if valid is None:
            valid = self.rng.random() < 0.5
        self.cycle(valid=valid, value=value, swap=1, coefs=coefs, flush=flush)


# --- coefficient sets -------------------------------------------------------------------------

def quantize(params, value):
    word = int(round(value * params.coef_one))
    return max(params.coef_min, min(params.coef_max, word))


def poles_inside(params, coefs, radius=1.0):
    _, _, _, a1, a2 = coefs
    roots = np.roots([1.0, a1 / params.coef_one, a2 / params.coef_one])
    return bool(np.all(np.abs(roots) < radius))


def random_stable_set(params, rng):
    """Random zeros and a stable pole pair (complex or real), gain scaled to about unity."""
    while True:
        if rng.random() < 0.7:
            radius = rng.choice([rng.uniform(0.3, 0.9), rng.uniform(0.9, 0.995)])
            angle = rng.uniform(0.05, math.pi - 0.05)
            a1 = -2 * radius * math.cos(angle)
            a2 = radius * radius
        else:
            pole_a, pole_b = rng.uniform(-0.95, 0.95), rng.uniform(-0.95, 0.95)
            a1 = -(pole_a + pole_b)
            a2 = pole_a * pole_b
        zero_radius = rng.uniform(0.0, 1.2)
        zero_angle = rng.uniform(0, math.pi)
        b = np.array([1.0, -2 * zero_radius * math.cos(zero_angle), zero_radius ** 2])
        # scale the numerator so the peak gain stays near one or somewhat above
        freqs = np.linspace(0, math.pi, 64)
        z = np.exp(-1j * freqs)
        gain = np.max(np.abs((b[0] + b[1] * z + b[2] * z * z) / (1 + a1 * z + a2 * z * z)))
        b = b * rng.uniform(0.3, 1.5) / gain
        coefs = tuple(quantize(params, value) for value in (b[0], b[1], b[2], a1, a2))
        if max(abs(value) for value in b) < 3.9 and poles_inside(params, coefs):
            return coefs


def extreme_sets(params):
    low, high = params.coef_min, params.coef_max
    return [
        (high, low, high, low, high),  # just under +4 and -4 everywhere, a1 = -4
        (low, low, low, low, low),
        (high, high, high, high, high),
        (low, high, low, 0, 0),  # FIR with extreme taps
        (params.coef_one, 0, 0, low, high),  # a1 = -4, a2 just under +4
        (high, 0, 0, low, 0),  # a1 = -4 alone: the feedback runs away upwards
    ]


def unstable_sets(params):
    one = params.coef_one
    return [
        (quantize(params, 0.5), 0, 0, quantize(params, -2.1), quantize(params, 1.0)),
        (quantize(params, 0.5), 0, 0, quantize(params, 2.1), quantize(params, 1.0)),
        (quantize(params, 0.2), 0, 0, quantize(params, -1.0), quantize(params, 1.05)),
        (one, quantize(params, -0.5), 0, quantize(params, 1.5), quantize(params, 0.9)),
    ]


# --- the whole stream -------------------------------------------------------------------------

def build(params, input_frac_w, seed):
    rng = random.Random(seed)
    stream = Stream(params, input_frac_w, rng)
    p = params

    # random initial state, then reset asserted between edges for two cycles
    for _ in range(6):
        stream.cycle(valid=rng.random() < 0.5, value=rng.uniform(-1e4, 1e4), check=0)
    stream.cycle(rst_n=0, valid=1, value=100.0)
    stream.cycle(rst_n=0, valid=0)

    # the reset set: passthrough
    stream.run(60, p_valid=0.7, kind="noise", amplitude=1.0)

    # random stable sets, swapped in on valid and on empty slots, random valid patterns
    for index in range(10):
        stream.swap(random_stable_set(p, rng), valid=index % 2 == 0, value=1000.0)
        stream.run(rng.randint(200, 500), p_valid=rng.choice([1.0, 0.9, 0.5, 0.2]),
                   kind=rng.choice(["noise", "sine", "step", "impulse"]),
                   amplitude=rng.choice([0.05, 0.3, 0.8]))

    # long gaps between samples
    stream.swap(random_stable_set(p, rng), valid=0)
    stream.run(1500, p_valid=0.8, kind="sine", amplitude=0.5, gap=(0.03, 50, 300))

    # Q2.24 extremes: -4, just under +4, a1 = -4; full-scale and small inputs
    for coefs in extreme_sets(p):
        stream.swap(coefs)
        stream.run(80, p_valid=0.8, kind="fullscale")
        stream.run(80, p_valid=0.8, kind="noise", amplitude=0.01)
        stream.cycle(flush=1, valid=rng.random() < 0.5, value=0.0)

    # unstable sets saturating both ways
    for coefs in unstable_sets(p):
        stream.swap(coefs, valid=0)
        stream.run(150, p_valid=0.9, kind="impulse", amplitude=0.2)
        stream.run(150, p_valid=0.9, kind="step", amplitude=0.8)
        stream.cycle(flush=1, valid=1, value=5.0)

    # swaps back to back, on valid and empty slots, each with its own set
    stream.swap(random_stable_set(p, rng), valid=1, value=300.0)
    stream.run(40)
    for pattern in ([1, 1, 1, 1], [0, 0, 0, 0], [1, 0, 1, 0, 1], [0, 1, 0, 1, 0], [1, 0, 0, 1]):
        for valid in pattern:
            stream.swap(random_stable_set(p, rng), valid=valid, value=rng.uniform(-2e4, 2e4)
                        * (1 << p.data_w) / 65536)
        stream.run(30, p_valid=0.7)

    # flush: with a valid sample, on an empty slot, with a swap on a valid and an empty slot,
    # twice in a row, and right after a swap
    stream.swap(random_stable_set(p, rng), valid=1)
    stream.run(50, amplitude=0.5)
    stream.cycle(flush=1, valid=1, value=1000.0)
    stream.run(30, amplitude=0.5)
    stream.cycle(flush=1, valid=0)
    stream.run(30, amplitude=0.5)
    stream.cycle(flush=1, valid=1, value=-500.0, swap=1, coefs=random_stable_set(p, rng))
    stream.run(30, amplitude=0.5)
    stream.cycle(flush=1, valid=0, swap=1, coefs=random_stable_set(p, rng))
    stream.run(30, amplitude=0.5)
    stream.cycle(flush=1, valid=1, value=200.0)
    stream.cycle(flush=1, valid=1, value=200.0)
    stream.run(20, amplitude=0.5)
    stream.swap(random_stable_set(p, rng), valid=1)
    stream.cycle(flush=1, valid=1, value=200.0)
    stream.run(30, amplitude=0.5)

    # reset mid-stream: one, two and three cycles long, with samples and swaps in flight
    for length in (1, 2, 3):
        stream.swap(random_stable_set(p, rng), valid=1)
        stream.run(40, amplitude=0.5)
        for _ in range(length):
            stream.cycle(rst_n=0, valid=rng.random() < 0.5, value=700.0)
        stream.run(40, amplitude=0.5)
    stream.cycle(rst_n=0, valid=1, value=0.0, swap=1, coefs=random_stable_set(p, rng))
    stream.run(30, amplitude=0.5)

    # soak: everything at once, rare events, stable and saturating sets
    pool = [random_stable_set(p, rng) for _ in range(12)] + extreme_sets(p) + unstable_sets(p)
    for index in range(6000):
        event = rng.random()
        valid = rng.random() < 0.7
        value = rng.uniform(-1, 1) * (1 << (p.data_w - 1)) * rng.choice([0.05, 0.5, 1.0])
        if event < 0.02:
            stream.cycle(valid=valid, value=value, swap=1, coefs=rng.choice(pool),
                         flush=rng.random() < 0.1)
        elif event < 0.03:
            stream.cycle(valid=valid, value=value, flush=1)
        elif event < 0.033:
            stream.cycle(valid=valid, value=value, rst_n=0)
        else:
            stream.cycle(valid=valid, value=value)
    stream.run(20)
    return stream


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--data-w", type=int, default=16)
    parser.add_argument("--coef-w", type=int, default=27)
    parser.add_argument("--coef-frac", type=int, default=24)
    parser.add_argument("--guard-w", type=int, default=model.DEFAULT.guard_w)
    parser.add_argument("--input-frac-w", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    params = model.Params(data_w=args.data_w, coef_w=args.coef_w, coef_frac=args.coef_frac,
                          sections=1, guard_w=args.guard_w)
    stream = build(params, args.input_frac_w, args.seed)
    stats = stream.stats
    for key in ("clamp_high", "clamp_low", "swap_valid", "swap_empty", "flush", "reset"):
        if stats[key] == 0:
            sys.exit(f"gen_biquad_vectors: the stream has no {key} cycle")
    with open(args.out, "w") as handle:
        handle.write("# gen_biquad_vectors.py %s input_frac_w=%d seed=%d (generated, not committed)\n"
                     % (params, args.input_frac_w, args.seed))
        handle.write("# " + " ".join("%s=%d" % item for item in stats.items()) + "\n")
        handle.write("\n".join(stream.lines) + "\n")
        handle.write("# end %d\n" % len(stream.lines))
    print("gen_biquad_vectors: %s: %s" % (os.path.basename(args.out),
                                          " ".join("%s=%d" % item for item in stats.items())))


if __name__ == "__main__":
    main()
