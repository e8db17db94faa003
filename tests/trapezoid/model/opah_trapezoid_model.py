"""opah_trapezoid reference model, written from doc/trapezoid.rst: Block, the integer cycle model
of the whole block pin by pin, built from one class or function per unit of the specification,
running the recursion d, p, r, s on modular words of the specification's widths. The independent
reading it is checked against (the closed-form impulse response convolved with the input) lives
in check_model.py."""

LATENCY = 4


def to_signed(value, width):
    """Two's complement value of the low `width` bits of `value`."""
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


def clog2(value):
    """Ceiling of log2 for value >= 1 (clog2(1) = 0)."""
    return (value - 1).bit_length()


def value_w(value):
    """Bits of an unsigned word that holds 0 .. value."""
    return clog2(value + 1)


class Params:
    """Block parameters and the specification's derived constants (opah_trapezoid_pkg)."""

    def __init__(self, data_w=16, rise_max=256, flat_max=256, decay_w=24, decay_frac=8,
                 energy_w=24, peak_max=1023):
        self.data_w = data_w
        self.rise_max = rise_max
        self.flat_max = flat_max
        self.decay_w = decay_w
        self.decay_frac = decay_frac
        self.energy_w = energy_w
        self.peak_max = peak_max
        self.a_w = data_w + 1
        self.d_w = data_w + 2
        self.p_w = clog2(rise_max * ((1 << data_w) - 1) + 1) + 1
        self.md_w = decay_w + data_w + 2
        self.r_max = ((rise_max * ((1 << data_w) - 1) << decay_frac)
                      + ((1 << decay_w) - 1) * ((1 << (data_w + 1)) - 2))
        self.r_w = clog2(self.r_max + 1) + 1
        self.hsum_max = rise_max * (2 * max((1 << decay_w) - 1, (rise_max - 1) << decay_frac)
                                    + ((flat_max + 1) << decay_frac))
        self.s_w = data_w + clog2(self.hsum_max + 1)
        self.shift_max = self.s_w - decay_frac - 1
        self.rise_pin_w = clog2(rise_max + 2)
        self.flat_pin_w = clog2(flat_max + 2)
        self.shift_pin_w = clog2(self.shift_max + 2)
        self.peak_pin_w = clog2(peak_max + 2)
        self.line1_delay_max = rise_max
        self.line1_depth = 1 << clog2(max(self.line1_delay_max, 2))
        self.line2_delay_max = rise_max + flat_max
        self.line2_depth = 1 << clog2(max(self.line2_delay_max, 2))
        self.peak_count_w = value_w(peak_max)
        self.latency = LATENCY
        self.data_min = -(1 << (data_w - 1))
        self.data_max = (1 << (data_w - 1)) - 1
        self.energy_min = -(1 << (energy_w - 1))
        self.energy_max = (1 << (energy_w - 1)) - 1
        self.decay_all_ones = (1 << decay_w) - 1
        self.m_max = self.decay_all_ones / (1 << decay_frac)
        legal = (4 <= data_w <= 24 and rise_max >= 1 and flat_max >= 0 and 1 <= decay_w <= 32
                 and 0 <= decay_frac <= decay_w and peak_max >= 0 and self.s_w <= 53
                 and 2 <= energy_w <= self.s_w - decay_frac)
        if not legal:
            raise ValueError("parameter set outside the specification's legal range")

    def generics(self):
        return {"DATA_W": self.data_w, "RISE_MAX": self.rise_max, "FLAT_MAX": self.flat_max,
                "DECAY_W": self.decay_w, "DECAY_FRAC": self.decay_frac,
                "ENERGY_W": self.energy_w, "PEAK_MAX": self.peak_max}

    def derived(self):
        """The specification's table of derived constants, by name."""
        return {"A_W": self.a_w, "D_W": self.d_w, "P_W": self.p_w, "MD_W": self.md_w,
                "R_W": self.r_w, "HSUM_MAX": self.hsum_max, "S_W": self.s_w,
                "SHIFT_MAX": self.shift_max, "RISE_PIN_W": self.rise_pin_w,
                "FLAT_PIN_W": self.flat_pin_w, "SHIFT_PIN_W": self.shift_pin_w,
                "PEAK_PIN_W": self.peak_pin_w, "LINE1_DELAY_MAX": self.line1_delay_max,
                "LINE1_DEPTH": self.line1_depth, "LINE2_DELAY_MAX": self.line2_delay_max,
                "LINE2_DEPTH": self.line2_depth, "PEAK_COUNT_W": self.peak_count_w,
                "LATENCY": self.latency}

    def __repr__(self):
        return "Params(" + ", ".join(f"{name}={value}" for name, value in
                                     self.generics().items()) + ")"


DEFAULT = Params()
REDUCED = Params(data_w=8, rise_max=8, flat_max=8, decay_w=12, decay_frac=4, energy_w=12,
                 peak_max=31)


# ---------------------------------------------------------------------------------------------
# Units.


class WorkingSet:
    """The captured, clamped settings: k, m, l = k + m, the decay word Mi (M = Mi / 2^DECAY_FRAC),
    the two shifts and the peaking delay."""

    __slots__ = ("k", "m", "l", "decay", "trap_shift", "energy_shift", "peak_delay")

    def __init__(self, k=1, m=0, decay=0, trap_shift=0, energy_shift=0, peak_delay=0):
        self.k = k
        self.m = m
        self.l = k + m
        self.decay = decay
        self.trap_shift = trap_shift
        self.energy_shift = energy_shift
        self.peak_delay = peak_delay

    def as_dict(self):
        return {name: getattr(self, name) for name in self.__slots__}

    def __eq__(self, other):
        return isinstance(other, WorkingSet) and self.as_dict() == other.as_dict()

    def __repr__(self):
        return "WorkingSet(" + ", ".join(f"{name}={value}" for name, value in
                                         self.as_dict().items()) + ")"


SETTING_PINS = ("rise", "flat", "decay", "trap_shift", "energy_shift", "peak_delay")


def capture(params, rise, flat, decay, trap_shift, energy_shift, peak_delay):
    """opah_trapezoid_settings at a capture: the working set and whether anything was clamped."""
    p = params
    k = min(max(rise, 1), p.rise_max)
    working = WorkingSet(k=k, m=min(flat, p.flat_max), decay=decay,
                         trap_shift=min(trap_shift, p.shift_max),
                         energy_shift=min(energy_shift, p.shift_max),
                         peak_delay=min(peak_delay, p.peak_max))
    clamped = int(rise == 0 or rise > p.rise_max or flat > p.flat_max
                  or trap_shift > p.shift_max or energy_shift > p.shift_max
                  or peak_delay > p.peak_max)
    return working, clamped


class DelayLine:
    """One opah_trapezoid_delay_line: a circular buffer on opah_ram_1r1w with a write pointer, a
    prefetch read one sample ahead, a bypass register for delay 1 and a fill counter.

    The RAM is never cleared (the macro tiles cannot be): each word carries a tag (capture
    number, sample index) so that a stale or never-written word reaching the filter is caught
    (AssertionError). `trace` holds what the last clock did, for the specification's table."""

    def __init__(self, depth, delay_max, width):
        if depth < max(delay_max, 2) or depth & (depth - 1):
            raise ValueError("delay line depth")
        self.depth = depth
        self.delay_max = delay_max
        self.width = width
        self.ram = [None] * depth       # (tag, value) or None: contents survive reset
        self.rd_data = None             # the wrapper's read data, held until the next read
        self.reset()

    def reset(self):
        """The asynchronous reset of the line's flops; the RAM and its read data are kept."""
        self.wr_ptr = 0
        self.fill = 0
        self.bypass = (None, 0)
        self.trace = None

    def restart(self):
        """A capture: write pointer and fill counter to 0, RAM contents kept."""
        self.wr_ptr = 0
        self.fill = 0

    def partner(self, delay, tag):
        """Partner of the sample being written now: the value written `delay` samples earlier,
        0 while fewer than `delay` samples were written. `tag` is the expected tag of that word.
        Returns (value, source)."""
        if self.fill < delay:
            return 0, "zero"
        word = self.bypass if delay == 1 else self.rd_data
        source = "bypass" if delay == 1 else "ram"
        if word is None or word[0] != tag:
            raise AssertionError(f"delay line partner {word} from {source}, expected tag {tag}")
        return word[1], source

    def write(self, value, delay, tag):
        """The clock that writes one sample: write, prefetch of the next sample's partner (not
        enabled when it would be ignored or served by the bypass), bypass, pointer, fill."""
        if not -(1 << (self.width - 1)) <= value < (1 << (self.width - 1)):
            raise AssertionError(f"delay line word {value} wider than {self.width} bits")
        write_address = self.wr_ptr
        fill_next = min(self.fill + 1, self.delay_max)
        read_address = None
        if delay >= 2 and fill_next >= delay:
            read_address = (write_address + 1 - delay) % self.depth
            if read_address == write_address:
                raise AssertionError("delay line reads the address it writes")
            self.rd_data = self.ram[read_address]
        self.ram[write_address] = (tag, value)
        self.bypass = (tag, value)
        self.wr_ptr = (write_address + 1) % self.depth
        self.fill = fill_next
        self.trace = (write_address, read_address)


def comb(x, partner_x, partner_a):
    """opah_trapezoid_comb: a(n) = x(n) - x(n-k), d(n) = a(n) - a(n-l)."""
    a = x - partner_x
    return a, a - partner_a


def pz_mult(params, decay, d):
    """opah_trapezoid_pz_mult: Mi x d, exact (it fits MD_W bits)."""
    product = decay * d
    if not -(1 << (params.md_w - 1)) <= product < (1 << (params.md_w - 1)):
        raise AssertionError(f"M d = {product} beyond MD_W")
    return product


class Accumulators:
    """opah_trapezoid_accum: p (P_W bits) and S (S_W bits, DECAY_FRAC fraction bits), each
    adding modulo 2^W. Widths can be narrowed for a wrap-around bench."""

    def __init__(self, params, p_w=None, s_w=None):
        self.params = params
        self.p_w = p_w or params.p_w
        self.s_w = s_w or params.s_w
        self.p = 0
        self.s = 0

    def restart(self):
        self.p = 0
        self.s = 0

    def add_p(self, d):
        self.p = to_signed(self.p + d, self.p_w)
        return self.p

    def s_next(self, md):
        """The s adder's output: S + p x 2^DECAY_FRAC + M d, modulo 2^S_W (p as held now)."""
        return to_signed(self.s + (self.p << self.params.decay_frac) + md, self.s_w)


def scale(params, s_word, shift, out_w):
    """opah_trapezoid_scale: round half up of S / 2^(DECAY_FRAC + shift), saturated to out_w
    bits. Returns (out, sat)."""
    total = params.decay_frac + shift
    constant = 1 << (total - 1) if total >= 1 else 0
    value = (s_word + constant) >> total
    low = -(1 << (out_w - 1))
    high = (1 << (out_w - 1)) - 1
    if value < low:
        return low, 1
    if value > high:
        return high, 1
    return value, 0


class PeakCapture:
    """opah_trapezoid_peak: idle or pending (remaining count, pile-up mark). step() takes one
    valid, unflushed sample in s3 and returns None or (pileup, trigger) for an event on it."""

    def __init__(self):
        self.restart()

    def restart(self):
        self.pending = 0
        self.remaining = 0
        self.mark = 0
        self.trigger = None

    def state(self):
        return (self.pending, self.remaining, self.mark)

    def step(self, trig, peak_delay, tag=None):
        if not self.pending:
            if not trig:
                return None
            if peak_delay == 0:
                return 0, tag
            self.pending = 1
            self.remaining = peak_delay
            self.mark = 0
            self.trigger = tag
            return None
        if self.remaining > 1:
            self.remaining -= 1
            self.mark |= trig
            return None
        event = (self.mark | trig, self.trigger)
        self.restart()
        return event


# ---------------------------------------------------------------------------------------------
# Cycle level: the whole block.

# rst_pulse is not a port: 1 in a cycle with rst_n low says that rst_n falls after the cycle's
# falling clock edge and rises again before the rising edge that ends it, so that it is high at
# every rising edge.
INPUT_PINS = ("rst_n", "rst_pulse", "in_valid", "in_data", "in_trig", "flush", "status_clear",
              "rise", "flat", "decay", "trap_shift", "energy_shift", "peak_delay")
OUTPUT_PINS = ("trap_valid", "trap_data", "trap_sat", "energy_valid", "energy", "energy_sat",
               "energy_pileup", "config_error", "trig_orphan")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1
PIN_DEFAULTS["rise"] = 1


def pin_widths(params):
    """Width of every input pin."""
    p = params
    widths = {name: 1 for name in INPUT_PINS}
    widths.update({"in_data": p.data_w, "rise": p.rise_pin_w, "flat": p.flat_pin_w,
                   "decay": p.decay_w, "trap_shift": p.shift_pin_w,
                   "energy_shift": p.shift_pin_w, "peak_delay": p.peak_pin_w})
    return widths


def output_widths(params):
    widths = {name: 1 for name in OUTPUT_PINS}
    widths.update({"trap_data": params.data_w, "energy": params.energy_w})
    return widths


class Slot:
    """A pipeline slot: valid, trig and the data field (x in s1, d in s2, M d in s3), with the
    model's bookkeeping (pins cycle, sample index)."""

    __slots__ = ("valid", "trig", "data", "pin_cycle", "index")

    def __init__(self, valid=0, trig=0, data=0, pin_cycle=None, index=None):
        self.valid = valid
        self.trig = trig
        self.data = data
        self.pin_cycle = pin_cycle
        self.index = index


class InputSlot(Slot):
    """Slot s1: the input stage and the settings registers after the edge that ends a cycle."""

    __slots__ = ("flush", "status_clear", "orphan", "settings", "capture")

    def __init__(self, flush=0, status_clear=0, orphan=0, settings=None, capture=0, **fields):
        super().__init__(**fields)
        self.flush = flush
        self.status_clear = status_clear
        self.orphan = orphan
        self.settings = settings or {name: 0 for name in SETTING_PINS}
        self.capture = capture


class Block:
    """Cycle model of opah_trapezoid.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts
    it) and returns the outputs in that cycle: flop outputs after that edge, or reset values while
    rst_n is low. Then it advances the state over the edge that ends the cycle. After each step,
    `events` says what that clock did."""

    def __init__(self, params=None):
        self.params = params or Params()
        p = self.params
        self.line1 = DelayLine(p.line1_depth, p.line1_delay_max, p.data_w)
        self.line2 = DelayLine(p.line2_depth, p.line2_delay_max, p.a_w)
        self.cycle = -1
        self.epoch = 0
        self._reset_all()
        self.events = self._no_events()

    # --- state -----------------------------------------------------------------------------

    def _reset_all(self):
        p = self.params
        self.sync_first = 0
        self.sync_out = 0
        self.first_clock = 1        # the pins of the first clock out of reset are captured
        self.s1 = InputSlot()
        self.s2 = Slot()
        self.s3 = Slot()
        self.working = WorkingSet()
        self.line1.reset()
        self.line2.reset()
        self.accum = Accumulators(p)
        self.peak = PeakCapture()
        self.count = 0              # valid samples written since the last capture
        self.trap_valid = 0
        self.trap_data = 0
        self.trap_sat = 0
        self.energy_valid = 0
        self.energy = 0
        self.energy_sat = 0
        self.energy_pileup = 0
        self.config_error = 0
        self.trig_orphan = 0

    @staticmethod
    def _no_events():
        return {"active": 0, "captured": None, "sample": None, "discarded": None,
                "dropped": [], "trap": None, "energy": None, "orphan": None, "line1": None,
                "line2": None, "peak": None, "pending_dropped": 0}

    def peek(self):
        return {
            "trap_valid": self.trap_valid,
            "trap_data": self.trap_data,
            "trap_sat": self.trap_sat,
            "energy_valid": self.energy_valid,
            "energy": self.energy,
            "energy_sat": self.energy_sat,
            "energy_pileup": self.energy_pileup,
            "config_error": self.config_error,
            "trig_orphan": self.trig_orphan,
        }

    # --- pins ------------------------------------------------------------------------------

    def _pins(self, pins):
        p = self.params
        unknown = set(pins) - set(INPUT_PINS)
        if unknown:
            raise KeyError(f"unknown pins {sorted(unknown)}")
        full = dict(PIN_DEFAULTS)
        full.update(pins)
        widths = pin_widths(p)
        for name in INPUT_PINS:
            value = full[name]
            if name == "in_data":
                if not p.data_min <= value <= (1 << p.data_w) - 1:
                    raise ValueError(f"in_data = {value} does not fit DATA_W")
                full[name] = to_signed(value, p.data_w)
            elif not 0 <= value < (1 << widths[name]):
                raise ValueError(f"{name} = {value} does not fit its {widths[name]} bits")
        if full["rst_pulse"] and full["rst_n"]:
            raise ValueError("rst_pulse in a cycle with rst_n high")
        return full

    def step(self, pins):
        pins = self._pins(pins)
        self.cycle += 1
        self.events = self._no_events()
        if not pins["rst_n"]:
            self._reset_all()
            if pins["rst_pulse"]:
                # Everything is cleared at once, but rst_n is high again at the edge that ends
                # the cycle: the synchronizer's first flop takes it there.
                self.sync_first = 1
            return self.peek()
        outputs = self.peek()
        if self.sync_out:
            self.events["active"] = 1
            self._edge(pins)
        self.sync_out, self.sync_first = self.sync_first, 1
        return outputs

    # --- one clock edge --------------------------------------------------------------------

    def _edge(self, pins):
        p = self.params
        ev = self.events
        s1, s2, s3 = self.s1, self.s2, self.s3
        flush_act = s1.flush

        # Settings: a capture in s1 is handed straight to the units in this clock.
        clamped = 0
        working = self.working
        if s1.capture:
            working, clamped = capture(p, **s1.settings)
            self.epoch += 1
            ev["captured"] = (working, clamped, s1.pin_cycle)

        # Accumulator s, scales and peak capture: the sample in s3, with p(n) in the p state.
        ev["peak"] = self.peak.state()
        if flush_act:
            self.accum.s = 0
            self.trap_valid = 0
            self.energy_valid = 0
            if self.peak.pending:
                ev["pending_dropped"] = 1
            self.peak.restart()
            ev["dropped"] = [slot.pin_cycle for slot in (s3, s2) if slot.valid]
        elif s3.valid:
            s_word = self.accum.s_next(s3.data)
            self.accum.s = s_word
            self.trap_data, self.trap_sat = scale(p, s_word, working.trap_shift, p.data_w)
            self.trap_valid = 1
            ev["trap"] = (self.epoch, s3.index, s3.pin_cycle, s_word)
            event = self.peak.step(s3.trig, working.peak_delay, (s3.index, s3.pin_cycle))
            self.energy_valid = 0
            if event is not None:
                pileup, trigger = event
                self.energy, self.energy_sat = scale(p, s_word, working.energy_shift,
                                                     p.energy_w)
                self.energy_pileup = pileup
                self.energy_valid = 1
                ev["energy"] = {"trigger": trigger, "sample": (s3.index, s3.pin_cycle),
                                "s": s_word, "pileup": pileup}
        else:
            self.trap_valid = 0
            self.energy_valid = 0

        # Accumulator p and the pole-zero multiply: the sample in s2.
        if flush_act:
            self.accum.p = 0
            self.s3 = Slot()
        elif s2.valid:
            self.accum.add_p(s2.data)
            self.s3 = Slot(1, s2.trig, pz_mult(p, working.decay, s2.data), s2.pin_cycle,
                           s2.index)
        else:
            self.s3 = Slot(0, 0, s3.data)

        # Delay lines and comb: the sample in s1.
        if flush_act:
            if s1.valid:
                ev["discarded"] = s1.pin_cycle
            self.line1.restart()
            self.line2.restart()
            self.count = 0
            self.s2 = Slot()
        elif s1.valid:
            index = self.count
            partner_x, source1 = self.line1.partner(working.k, (self.epoch, index - working.k))
            partner_a, source2 = self.line2.partner(working.l, (self.epoch, index - working.l))
            a, d = comb(s1.data, partner_x, partner_a)
            if not -(1 << (p.d_w - 1)) <= d < (1 << (p.d_w - 1)):
                raise AssertionError(f"d = {d} beyond D_W")
            self.line1.write(s1.data, working.k, (self.epoch, index))
            self.line2.write(a, working.l, (self.epoch, index))
            ev["line1"] = (index, partner_x, source1) + self.line1.trace
            ev["line2"] = (index, partner_a, source2) + self.line2.trace
            ev["sample"] = (self.epoch, index, s1.pin_cycle)
            self.count += 1
            self.s2 = Slot(1, s1.trig, d, s1.pin_cycle, index)
        else:
            self.s2 = Slot(0, 0, s2.data)

        # Status: what this clock's slot causes wins over the clear that came with it.
        clear = s1.status_clear
        if s1.orphan:
            ev["orphan"] = s1.pin_cycle
        self.config_error = 1 if clamped else (0 if clear else self.config_error)
        self.trig_orphan = 1 if s1.orphan else (0 if clear else self.trig_orphan)
        if s1.capture:
            self.working = working

        # Input stage and settings registers.
        self.s1 = InputSlot(
            valid=pins["in_valid"], trig=pins["in_trig"] & pins["in_valid"],
            data=pins["in_data"], pin_cycle=self.cycle, flush=pins["flush"],
            status_clear=pins["status_clear"],
            orphan=int(bool(pins["in_trig"] and not pins["in_valid"])),
            settings={name: pins[name] for name in SETTING_PINS},
            capture=int(bool(self.first_clock or pins["flush"])))
        self.first_clock = 0


# ---------------------------------------------------------------------------------------------
# Sample level, same recursion: for long runs where the cycle model would be slow.


def filter_words(params, working, samples, p_w=None, s_w=None, with_p=False):
    """The S words of the recursion for a sample sequence from a capture (x(n) = 0 before),
    modular accumulators of P_W and S_W bits unless narrowed; with_p: also the p words."""
    accum = Accumulators(params, p_w, s_w)
    p_words = []
    k, l = working.k, working.l
    history = []
    out = []
    md = None
    p_held = 0
    for n, x in enumerate(samples):
        history.append(x)
        x_k = history[n - k] if n >= k else 0
        a_n = x - x_k
        x_l = history[n - l] if n >= l else 0
        x_kl = history[n - k - l] if n >= k + l else 0
        a_l = x_l - x_kl
        d = a_n - a_l
        p_held = accum.add_p(d)
        p_words.append(p_held)
        md = pz_mult(params, working.decay, d)
        accum.s = to_signed(accum.s + (p_held << params.decay_frac) + md, accum.s_w)
        out.append(accum.s)
    return (out, p_words) if with_p else out
