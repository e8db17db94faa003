"""opah-shaper reference model: integer cycle model of the block, written from doc/shaper.rst.

Python integers only in the bit-exact path. Section is one biquad section cycle by cycle, Block the
whole opah_shaper pin by pin; section_filter and cascade_filter are the plain sample-level recursion
that the cycle model is checked against.
"""

WORDS_PER_SECTION = 5


def to_signed(value, width):
    """Two's complement value of the low `width` bits of `value`."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def clog2(value):
    return (value - 1).bit_length()


class Params:
    """Block parameters and the specification's derived constants."""

    def __init__(self, data_w=16, coef_w=27, coef_frac=24, sections=3, guard_w=17):
        if not (data_w >= 4 and guard_w >= 1 and coef_frac >= 2 and coef_w >= coef_frac + 2
                and sections >= 1):
            raise ValueError("parameter set outside the specification's legal range")
        self.data_w = data_w
        self.coef_w = coef_w
        self.coef_frac = coef_frac
        self.sections = sections
        self.guard_w = guard_w
        self.sample_w = data_w + guard_w
        self.latency = sections + 2
        self.frame_bits = sections * WORDS_PER_SECTION * coef_w
        self.acc_w = coef_w + self.sample_w + 2
        self.count_w = clog2(self.frame_bits + 2)
        self.y_min = -(1 << (data_w - 1)) << guard_w
        self.y_max = ((1 << (data_w - 1)) - 1) << guard_w
        self.data_min = -(1 << (data_w - 1))
        self.data_max = (1 << (data_w - 1)) - 1
        self.coef_min = -(1 << (coef_w - 1))
        self.coef_max = (1 << (coef_w - 1)) - 1
        self.coef_one = 1 << coef_frac

    def passthrough(self):
        """The reset coefficient set: b0 = 1.0, all others 0."""
        return (self.coef_one, 0, 0, 0, 0)

    def __repr__(self):
        return (f"Params(data_w={self.data_w}, coef_w={self.coef_w}, coef_frac={self.coef_frac}, "
                f"sections={self.sections}, guard_w={self.guard_w})")


DEFAULT = Params()
REDUCED = Params(data_w=8, coef_w=12, coef_frac=10, sections=2, guard_w=4)


class Slot:
    """The sample slot: valid, swap, ovr, sat and data (signed, internal format)."""

    __slots__ = ("valid", "swap", "ovr", "sat", "data")

    def __init__(self, valid=0, swap=0, ovr=0, sat=0, data=0):
        self.valid = int(bool(valid))
        self.swap = int(bool(swap))
        self.ovr = int(bool(ovr))
        self.sat = int(bool(sat))
        self.data = int(data)

    def astuple(self):
        return (self.valid, self.swap, self.ovr, self.sat, self.data)

    def __eq__(self, other):
        return isinstance(other, Slot) and self.astuple() == other.astuple()

    def __repr__(self):
        return "Slot(valid=%d, swap=%d, ovr=%d, sat=%d, data=%d)" % self.astuple()


def normalize_coefs(params, coefs):
    """A coefficient set as five signed COEF_W-bit ints; accepts signed or unsigned encodings."""
    if len(coefs) != WORDS_PER_SECTION:
        raise ValueError("a coefficient set has five words (b0, b1, b2, a1, a2)")
    words = []
    for word in coefs:
        word = int(word)
        if not -(1 << (params.coef_w - 1)) <= word < (1 << params.coef_w):
            raise ValueError(f"coefficient {word} does not fit COEF_W = {params.coef_w}")
        words.append(to_signed(word, params.coef_w))
    return tuple(words)


def round_clamp(params, acc):
    """Round an exact section sum once, half up, to the internal format, then clamp.

    Returns (y, clamped)."""
    rounded = (acc + (1 << (params.coef_frac - 1))) >> params.coef_frac
    if rounded > params.y_max:
        return params.y_max, True
    if rounded < params.y_min:
        return params.y_min, True
    return rounded, False


def round_output(params, value):
    """Output stage: internal sample rounded half up to DATA_W (never overflows in range)."""
    return (value + (1 << (params.guard_w - 1))) >> params.guard_w


def _check_acc(params, acc):
    # The specification sizes ACC_W so that no sum of in-range operands wraps; the model checks it.
    limit = 1 << (params.acc_w - 1)
    if not -limit <= acc < limit:
        raise AssertionError(f"sum {acc} exceeds ACC_W = {params.acc_w}")
    return acc


# ---------------------------------------------------------------------------------------------
# Sample level: the plain DF-I recursion.


class SectionRecursion:
    """Sample-level DF-I biquad: y = b0 x + b1 x1 + b2 x2 - a1 y1 - a2 y2, rounded and clamped.

    Inputs carry input_frac_w fraction bits (0: plain DATA_W integers, GUARD_W: internal format);
    outputs are in the internal format."""

    def __init__(self, params, coefs, input_frac_w=0):
        if not 0 <= input_frac_w <= params.guard_w:
            raise ValueError("input_frac_w must lie in 0 .. GUARD_W")
        self.params = params
        self.align = params.guard_w - input_frac_w
        self.input_w = params.data_w + input_frac_w
        self.set_coefs(coefs)
        self.clear()

    def set_coefs(self, coefs):
        self.coefs = normalize_coefs(self.params, coefs)

    def clear(self):
        self.x_hist = [0, 0]
        self.y_hist = [0, 0]

    def filter(self, sample):
        """One sample in, (y, clamped) out."""
        if not -(1 << (self.input_w - 1)) <= sample < (1 << (self.input_w - 1)):
            raise ValueError(f"sample {sample} outside the {self.input_w}-bit input range")
        b0, b1, b2, a1, a2 = self.coefs
        x1, x2 = self.x_hist
        y1, y2 = self.y_hist
        feedforward = (b0 * sample + b1 * x1 + b2 * x2) << self.align
        acc = _check_acc(self.params, feedforward - a1 * y1 - a2 * y2)
        y, clamped = round_clamp(self.params, acc)
        self.x_hist = [sample, x1]
        self.y_hist = [y, y1]
        return y, clamped


def section_filter(params, coefs, samples, input_frac_w=0):
    """Filter a sample list through one section from zero state.

    samples carry input_frac_w fraction bits; returns (outputs in the internal format, clamped
    flags)."""
    section = SectionRecursion(params, coefs, input_frac_w)
    outputs = []
    clamped = []
    for sample in samples:
        y, was_clamped = section.filter(int(sample))
        outputs.append(y)
        clamped.append(was_clamped)
    return outputs, clamped


class Cascade:
    """Sample-level cascade of SECTIONS recursions; coefficients swap whole between two samples."""

    def __init__(self, params, coefsets=None):
        self.params = params
        if coefsets is None:
            coefsets = [params.passthrough()] * params.sections
        if len(coefsets) != params.sections:
            raise ValueError("one coefficient set per section")
        self.sections = [
            SectionRecursion(params, coefs, 0 if index == 0 else params.guard_w)
            for index, coefs in enumerate(coefsets)
        ]

    def set_coefs(self, coefsets):
        for section, coefs in zip(self.sections, coefsets, strict=True):
            section.set_coefs(coefs)

    def clear(self):
        for section in self.sections:
            section.clear()

    def filter(self, sample):
        """One DATA_W sample in: (out_data, internal value, sat flag, clamped list per section)."""
        value = int(sample)
        clamped = []
        for section in self.sections:
            value, was_clamped = section.filter(value)
            clamped.append(was_clamped)
        return round_output(self.params, value), value, any(clamped), clamped


def cascade_filter(params, coefsets, samples):
    """section_filter chained through the cascade and the output rounding, one coefficient set.

    Returns (out_data, sat flags, clamped flags per section as a list of lists)."""
    values = [int(sample) for sample in samples]
    per_section = []
    frac = 0
    for coefs in coefsets:
        values, clamped = section_filter(params, coefs, values, frac)
        per_section.append(clamped)
        frac = params.guard_w
    out_data = [round_output(params, value) for value in values]
    sat = [any(flags) for flags in zip(*per_section)] if per_section else []
    return out_data, sat, per_section


def disc_value(params, sample, negative):
    """The discriminator's compared value: the sample, or its saturated negation."""
    if negative:
        return min(-sample, params.data_max)
    return sample


# ---------------------------------------------------------------------------------------------
# Cycle level: one opah_biquad.


class Section:
    """Cycle model of one opah_biquad.

    step(slot_in, shadow, flush) takes the incoming slot and the section's shadow slice in the cycle
    and returns the outgoing slot registered at the edge that ends it and the saturation set pulse
    of the cycle."""

    def __init__(self, params, input_frac_w=0):
        if not 0 <= input_frac_w <= params.guard_w:
            raise ValueError("input_frac_w must lie in 0 .. GUARD_W")
        self.params = params
        self.input_frac_w = input_frac_w
        self.align = params.guard_w - input_frac_w
        self.reset()

    def reset(self):
        """Asynchronous reset: zero state, passthrough active set, empty outgoing slot."""
        self.active = self.params.passthrough()
        self.x1 = 0
        self.x2 = 0
        self.y1 = 0
        self.y2 = 0
        self.pre_term = 0
        self.out = Slot()

    def _pre_term(self, coefs, x_now, x_prev, y_prev):
        _, b1, b2, _, a2 = coefs
        return _check_acc(self.params, ((b1 * x_now + b2 * x_prev) << self.align) - a2 * y_prev)

    def step(self, slot_in, shadow, flush=0):
        params = self.params
        shadow = normalize_coefs(params, shadow)
        valid = bool(slot_in.valid)
        swap = bool(slot_in.swap)
        flush = bool(flush)
        # Section 0 keeps only the DATA_W integer bits of the slot; later sections the whole sample.
        x_now = to_signed(slot_in.data, params.sample_w) >> self.align
        b0, _, _, a1, _ = self.active
        pre_coefs = shadow if swap else self.active
        sat_set = 0
        if flush:
            self.x1 = self.x2 = self.y1 = self.y2 = self.pre_term = 0
        elif valid:
            # Closing sum with the active b0, a1 and the pre-term formed one sample earlier.
            acc = _check_acc(params, ((b0 * x_now) << self.align) + self.pre_term - a1 * self.y1)
            y_new, clamped = round_clamp(params, acc)
            pre_next = self._pre_term(pre_coefs, x_now, self.x1, self.y1)
            self.y2, self.y1 = self.y1, y_new
            self.x2, self.x1 = self.x1, x_now
            self.pre_term = pre_next
            sat_set = int(clamped)
            self.out = Slot(1, swap, slot_in.ovr, slot_in.sat or clamped, self.y1)
        elif swap:
            # Swap in an empty slot: the pre-term the next sample will see, with the new set.
            self.pre_term = self._pre_term(pre_coefs, self.x1, self.x2, self.y2)
        if swap:
            self.active = shadow
        self.out = Slot(valid and not flush, swap, self.out.ovr, self.out.sat, self.y1)
        return self.out, sat_set


# ---------------------------------------------------------------------------------------------
# Coefficient frames.


def frame_bits(params, coefsets):
    """The serial frame in send order: section 0 first, b0 b1 b2 a1 a2, each word MSB first."""
    if len(coefsets) != params.sections:
        raise ValueError("one coefficient set per section")
    bits = []
    for coefs in coefsets:
        for word in normalize_coefs(params, coefs):
            unsigned = to_unsigned(word, params.coef_w)
            bits.extend((unsigned >> index) & 1 for index in range(params.coef_w - 1, -1, -1))
    return bits


def chain_from_bits(params, bits):
    """The shadow chain (an int of FRAME_BITS bits) after shifting `bits` into the reset chain."""
    chain = chain_from_coefsets(params, [params.passthrough()] * params.sections)
    mask = (1 << params.frame_bits) - 1
    for bit in bits:
        chain = ((chain << 1) | (bit & 1)) & mask
    return chain


def chain_from_coefsets(params, coefsets):
    value = 0
    for bit in frame_bits(params, coefsets):
        value = (value << 1) | bit
    return value


def shadow_slice(params, chain, section):
    """Section k's coefficient set from the chain: bits [FRAME_BITS-1-k*5*COEF_W -: 5*COEF_W]."""
    slice_w = WORDS_PER_SECTION * params.coef_w
    low = params.frame_bits - (section + 1) * slice_w
    slice_bits = (chain >> low) & ((1 << slice_w) - 1)
    return tuple(
        to_signed(slice_bits >> ((WORDS_PER_SECTION - 1 - word) * params.coef_w), params.coef_w)
        for word in range(WORDS_PER_SECTION))


def coefsets_from_bits(params, bits):
    """Inverse of frame_bits."""
    if len(bits) != params.frame_bits:
        raise ValueError("a frame has FRAME_BITS bits")
    chain = 0
    for bit in bits:
        chain = (chain << 1) | (bit & 1)
    return [shadow_slice(params, chain, section) for section in range(params.sections)]


# ---------------------------------------------------------------------------------------------
# Cycle level: the whole block.

INPUT_PINS = ("rst_n", "adc_valid", "adc_data", "adc_ovr", "coef_load", "coef_data",
              "coef_commit", "flush", "status_clear", "trig_threshold", "trig_hysteresis",
              "trig_negative")
OUTPUT_PINS = ("out_valid", "out_data", "out_ovr", "out_sat", "trig_pulse", "coef_busy",
               "coef_error", "coef_sdo", "sat_sticky")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1


class Block:
    """Cycle model of opah_shaper.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts it)
    and returns the outputs in that cycle: flop outputs after that edge, or reset values while rst_n
    is low. Then it advances the state over the edge that ends the cycle."""

    def __init__(self, params=None):
        self.params = params or Params()
        p = self.params
        self.sections = [Section(p, 0 if index == 0 else p.guard_w) for index in range(p.sections)]
        self.reset_chain = chain_from_coefsets(p, [p.passthrough()] * p.sections)
        self.events = {}
        self._reset_all()

    @staticmethod
    def cascade_filter(params, coefsets, samples):
        """Sample-level check: the cascade as section_filter chained, one coefficient set."""
        return cascade_filter(params, coefsets, samples)

    def _reset_all(self):
        self.sync_first = 0
        self.sync_out = 0
        # Loader.
        self.chain = self.reset_chain
        self.bit_count = 0
        self.frame_bad = 0
        # Input stage slot s1.
        self.slot_s1 = Slot()
        for section in self.sections:
            section.reset()
        # Output stage and discriminator.
        self.out_valid = 0
        self.out_data = 0
        self.out_ovr = 0
        self.out_sat = 0
        self.trig_pulse = 0
        self.disc_armed = 0
        self.thr_q = 0
        self.hyst_q = 0
        self.neg_q = 0
        # Status.
        self.sat_sticky = 0
        self.coef_error = 0

    def _incoming_slots(self):
        """Incoming slot of each section, then the output stage's."""
        return [self.slot_s1] + [section.out for section in self.sections]

    def busy(self):
        # A marker in a section's incoming slot: that section still reads its shadow slice.
        return int(any(slot.swap for slot in self._incoming_slots()[:self.params.sections]))

    def peek(self):
        """Outputs of the current cycle if rst_n stays high (they do not depend on other pins)."""
        return {
            "out_valid": self.out_valid,
            "out_data": self.out_data,
            "out_ovr": self.out_ovr,
            "out_sat": self.out_sat,
            "trig_pulse": self.trig_pulse,
            "coef_busy": self.busy(),
            "coef_error": self.coef_error,
            "coef_sdo": (self.chain >> (self.params.frame_bits - 1)) & 1,
            "sat_sticky": self.sat_sticky,
        }

    def _pins(self, pins):
        p = self.params
        unknown = set(pins) - set(INPUT_PINS)
        if unknown:
            raise KeyError(f"unknown pins {sorted(unknown)}")
        full = dict(PIN_DEFAULTS)
        full.update(pins)
        for name in INPUT_PINS:
            if name in ("adc_data", "trig_threshold"):
                if not p.data_min <= full[name] <= (1 << p.data_w) - 1:
                    raise ValueError(f"{name} = {full[name]} does not fit DATA_W")
                full[name] = to_signed(full[name], p.data_w)
            elif name == "trig_hysteresis":
                if not 0 <= full[name] < (1 << p.data_w):
                    raise ValueError(f"trig_hysteresis = {full[name]} does not fit DATA_W")
            elif full[name] not in (0, 1):
                raise ValueError(f"{name} = {full[name]} is not a bit")
        return full

    def step(self, pins):
        pins = self._pins(pins)
        self.events = {"accepted": 0, "rejected": 0, "refused": 0, "captured": 0}
        if not pins["rst_n"]:
            self._reset_all()
            return self.peek()
        outputs = self.peek()
        if self.sync_out:
            self.events["captured"] = 1
            self._edge(pins)
        self.sync_out, self.sync_first = self.sync_first, 1
        return outputs

    def _edge(self, pins):
        p = self.params
        flush = pins["flush"]
        busy = self.busy()

        # Coefficient loader.
        load = pins["coef_load"]
        commit = pins["coef_commit"]
        accepted = 0
        error_set = 0
        chain = self.chain
        bit_count = self.bit_count
        frame_bad = self.frame_bad
        if busy:
            if load or commit:
                frame_bad = 1
                error_set = 1
                self.events["refused"] = 1
        else:
            if load:
                chain = ((chain << 1) | pins["coef_data"]) & ((1 << p.frame_bits) - 1)
                bit_count = min(bit_count + 1, p.frame_bits + 1)
            if commit:
                if bit_count == p.frame_bits and not frame_bad:
                    accepted = 1
                else:
                    error_set = 1
                    self.events["rejected"] = 1
                bit_count = 0
                frame_bad = 0
        self.events["accepted"] = accepted

        # Sections, all from the slots and chain as they are in this cycle.
        incoming = self._incoming_slots()
        sat_set = 0
        for index, section in enumerate(self.sections):
            shadow = shadow_slice(p, self.chain, index)
            _, section_sat = section.step(incoming[index], shadow, flush)
            sat_set |= section_sat << index

        # Output stage and discriminator on the last section's outgoing slot.
        last = incoming[p.sections]
        trig = 0
        if flush:
            self.disc_armed = 0
            self.out_valid = 0
        else:
            self.out_valid = last.valid
            if last.valid:
                rounded = round_output(p, last.data)
                self.out_data = rounded
                self.out_ovr = last.ovr
                self.out_sat = last.sat
                value = disc_value(p, rounded, self.neg_q)
                if self.disc_armed and value >= self.thr_q:
                    trig = 1
                    self.disc_armed = 0
                elif not self.disc_armed and value < self.thr_q - self.hyst_q:
                    self.disc_armed = 1
        self.trig_pulse = trig
        self.thr_q = pins["trig_threshold"]
        self.hyst_q = pins["trig_hysteresis"]
        self.neg_q = pins["trig_negative"]

        # Input stage: the sample, and the marker of a commit accepted in this cycle.
        s1 = self.slot_s1
        if pins["adc_valid"] and not flush:
            self.slot_s1 = Slot(1, accepted, pins["adc_ovr"], 0, pins["adc_data"] << p.guard_w)
        else:
            self.slot_s1 = Slot(0, accepted, s1.ovr, 0, s1.data)

        # Loader registers and the sticky flags (a set wins over a same-edge clear).
        self.chain = chain
        self.bit_count = bit_count
        self.frame_bad = frame_bad
        clear = pins["status_clear"]
        sticky_mask = (1 << p.sections) - 1
        self.sat_sticky = (self.sat_sticky & ~(sticky_mask if clear else 0) | sat_set) & sticky_mask
        self.coef_error = 1 if error_set else (0 if clear else self.coef_error)
