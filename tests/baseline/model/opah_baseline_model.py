"""opah_baseline reference model, written from doc/baseline.rst: Block, the integer cycle model
of the whole baseline restorer pin by pin, built from one class or function per unit of the
specification (input stage, settings, gate with its shut limit, admission line, window with its
ring and read-ahead, restore, sticky flags). The sample-level reading it is checked against lives
in check_model.py."""

LATENCY_EXTRA = 3
SHUT_LIMIT_MAX = 1 << 20      # opah_baseline_pkg::SHUT_LIMIT_MAX
SHUT_LIMIT_GATE_MIN = 2       # the gate alone; the top takes PRE_GUARD_MAX + 1 and up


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
    """Block parameters and the specification's derived constants (opah_baseline_pkg)."""

    def __init__(self, data_w=16, avg_log2_max=10, pre_guard_max=31, hold_max=1023,
                 shut_limit=4096):
        legal = (4 <= data_w <= 16 and 1 <= avg_log2_max <= 12 and 1 <= pre_guard_max <= 63
                 and 1 <= hold_max <= 65535 and pre_guard_max + 1 <= shut_limit <= SHUT_LIMIT_MAX)
        if not legal:
            raise ValueError("parameter set outside the specification's legal range")
        self.data_w = data_w
        self.avg_log2_max = avg_log2_max
        self.pre_guard_max = pre_guard_max
        self.hold_max = hold_max
        self.shut_limit = shut_limit
        self.s_w = data_w + avg_log2_max
        self.diff_w = self.s_w + 1
        self.n_w = value_w(avg_log2_max)
        self.g_w = value_w(pre_guard_max)
        self.h_w = value_w(hold_max)
        self.shut_w = value_w(shut_limit - 1)
        self.avg_pin_w = self.n_w + 1
        self.guard_pin_w = self.g_w + 1
        self.hold_pin_w = self.h_w + 1
        self.ring_samples = 1 << avg_log2_max
        self.ram_depth = 1 << (avg_log2_max - 1)
        self.ram_width = 2 * data_w
        self.latency_extra = LATENCY_EXTRA
        self.data_min = -(1 << (data_w - 1))
        self.data_max = (1 << (data_w - 1)) - 1
        self.threshold_max = (1 << data_w) - 1
        self.s_min = -(1 << (self.s_w - 1))
        self.s_max = (1 << (self.s_w - 1)) - 1
        self.text = "Params(" + ", ".join(f"{name}={value}" for name, value in
                                          self.generics().items()) + ")"

    def generics(self):
        return {"DATA_W": self.data_w, "AVG_LOG2_MAX": self.avg_log2_max,
                "PRE_GUARD_MAX": self.pre_guard_max, "HOLD_MAX": self.hold_max,
                "SHUT_LIMIT": self.shut_limit}

    def derived(self):
        """The specification's table of derived constants, by name."""
        return {"S_W": self.s_w, "DIFF_W": self.diff_w, "N_W": self.n_w, "G_W": self.g_w,
                "H_W": self.h_w, "SHUT_W": self.shut_w, "AVG_PIN_W": self.avg_pin_w,
                "GUARD_PIN_W": self.guard_pin_w, "HOLD_PIN_W": self.hold_pin_w,
                "RING_SAMPLES": self.ring_samples, "RAM_DEPTH": self.ram_depth,
                "RAM_WIDTH": self.ram_width, "LATENCY_EXTRA": self.latency_extra}

    def __repr__(self):
        return self.text


DEFAULT = Params()
REDUCED = Params(data_w=8, avg_log2_max=3, pre_guard_max=3, hold_max=15, shut_limit=32)

INPUT_PINS = ("rst_n", "in_data", "in_valid", "in_trig", "flush", "status_clear", "avg_log2",
              "gate_threshold", "gate_hold", "pre_guard")
OUTPUT_PINS = ("out_data", "out_valid", "out_sat", "out_trig", "out_admitted", "restored_ok",
               "baseline_valid", "baseline_value", "sat_sticky", "config_error")
SETTING_PINS = ("avg_log2", "gate_threshold", "gate_hold", "pre_guard")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1
# Not a pin: set in a line whose rst_n is 0 when rst_n is low only between the two edges of that
# cycle (it falls after the edge that starts the cycle and rises before the edge that ends it).
RESET_PULSE = "rst_n_pulse"
SIGNED_OUTPUTS = ("out_data", "baseline_value")


def pin_widths(params):
    """Width of every input pin, by name."""
    p = params
    widths = {name: 1 for name in INPUT_PINS}
    widths.update({"in_data": p.data_w, "avg_log2": p.avg_pin_w, "gate_threshold": p.data_w,
                   "gate_hold": p.hold_pin_w, "pre_guard": p.guard_pin_w})
    return widths


def output_widths(params):
    """Width of every output pin, by name."""
    widths = {name: 1 for name in OUTPUT_PINS}
    widths.update({"out_data": params.data_w, "baseline_value": params.s_w})
    return widths


# ---------------------------------------------------------------------------------------------
# Units.


class Working:
    """The captured, clamped settings: N, T, H and G."""

    __slots__ = ("n", "t", "h", "g")

    def __init__(self, n=0, t=0, h=0, g=0):
        self.n = n
        self.t = t
        self.h = h
        self.g = g

    def as_dict(self):
        return {name: getattr(self, name) for name in self.__slots__}

    def __eq__(self, other):
        return isinstance(other, Working) and self.as_dict() == other.as_dict()

    def __repr__(self):
        return "Working(" + ", ".join(f"{name}={value}" for name, value in
                                      self.as_dict().items()) + ")"


def capture(params, avg_log2, gate_threshold, gate_hold, pre_guard):
    """opah_baseline_settings at a capture: the working set and whether anything was clamped."""
    p = params
    working = Working(n=min(avg_log2, p.avg_log2_max), t=gate_threshold,
                      h=min(gate_hold, p.hold_max), g=min(pre_guard, p.pre_guard_max))
    clamped = int(avg_log2 > p.avg_log2_max or gate_hold > p.hold_max
                  or pre_guard > p.pre_guard_max)
    return working, clamped


def exceeds(params, x, baseline, threshold):
    """The self-gating test abs(x 2^A - b) > T 2^A, computed as the gate does: the difference in
    DIFF_W bits (checked not to wrap) against +-T 2^A."""
    a = params.avg_log2_max
    diff = (x << a) - baseline
    if to_signed(diff, params.diff_w) != diff:
        raise AssertionError(f"x 2^A - b = {diff} wraps in DIFF_W")
    limit = threshold << a
    return int(diff > limit or diff < -limit)


class Gate:
    """opah_baseline_gate: the withdraw and admit verdict on the s1 slot, the hold counter, the
    trigger-hold counter and the shut counter with its restart of the window (Shut limit): the
    counter counts the self-gating samples without a trigger outside a trigger's hold, only an
    admission (or a flush, a reset, the restart) clears it, and every other slot leaves it.
    `shut_limit` runs the gate alone at a limit of its own (2 .. 2^20; the block's is the
    parameter set's)."""

    def __init__(self, params, shut_limit=None):
        self.params = params
        self.shut_limit = params.shut_limit if shut_limit is None else shut_limit
        if not SHUT_LIMIT_GATE_MIN <= self.shut_limit <= SHUT_LIMIT_MAX:
            raise ValueError(f"the gate's SHUT_LIMIT {self.shut_limit} outside 2 .. 2^20")
        self.reset()

    def reset(self):
        self.hold = 0
        self.trig_hold = 0
        self.shut = 0
        self.restart = 0
        self.in_trig_hold = 0
        self.counted = 0

    def step(self, valid, trig, x, flush, working, full, baseline):
        """One s1 clock: returns (withdraw, admit, self_gate, held, restart), restart the shut
        limit's restart of the window at the edge ending this clock, and advances the counters;
        `in_trig_hold` tells whether the slot was in a trigger's hold, `counted` whether the shut
        counter counted it."""
        p = self.params
        self.restart = 0
        self.in_trig_hold = 0
        self.counted = 0
        if flush:
            self.reset()
            return 0, 0, 0, 0, 0
        self_gate = int(bool(valid and full) and exceeds(p, x, baseline, working.t))
        withdraw = int(bool(trig or self_gate))
        held = int(self.hold != 0)
        in_trig_hold = int(self.trig_hold != 0)
        admit = int(bool(valid and not withdraw and not held))
        if admit and in_trig_hold:
            raise AssertionError("a slot in a trigger's hold is admitted")
        counted = int(bool(self_gate and not trig and not in_trig_hold))
        if admit:
            self.shut = 0
        elif counted:
            if self.shut == self.shut_limit - 1:
                self.shut = 0
                self.restart = 1
            else:
                self.shut += 1
        if self.restart:
            self.hold = 0
        elif withdraw:
            self.hold = working.h
        elif self.hold:
            self.hold -= 1
        if trig:
            self.trig_hold = working.h
        elif self.trig_hold:
            self.trig_hold -= 1
        self.in_trig_hold = in_trig_hold
        self.counted = counted
        if self.hold > p.hold_max:
            raise AssertionError("hold counter above HOLD_MAX")
        if self.hold < self.trig_hold:
            raise AssertionError(f"hold counter {self.hold} below the trigger-hold counter "
                                 f"{self.trig_hold}")
        if not 0 <= self.shut <= self.shut_limit - 1:
            raise AssertionError(f"shut counter {self.shut} above SHUT_LIMIT - 1")
        return withdraw, admit, self_gate, held, self.restart


class Entry:
    """A slot of the admission line or the decision slot s2 (slot2_t), with the model's
    bookkeeping: the pins cycle of its sample and its G."""

    __slots__ = ("valid", "trig", "admit", "data", "pin_cycle", "guard")

    def __init__(self, valid=0, trig=0, admit=0, data=0, pin_cycle=None, guard=None):
        self.valid = valid
        self.trig = trig
        self.admit = admit
        self.data = data
        self.pin_cycle = pin_cycle
        self.guard = guard

    def withdrawn(self):
        return Entry(self.valid, self.trig, 0, self.data, self.pin_cycle, self.guard)


class Guard:
    """opah_baseline_guard: PRE_GUARD_MAX entries that shift every clock, the tap at G, a
    withdraw clearing every admit mark on the way; the decision slot s2."""

    def __init__(self, params):
        self.params = params
        self.reset()

    def reset(self):
        self.line = [Entry() for _ in range(self.params.pre_guard_max)]
        self.s2 = Entry()

    def step(self, entering, withdraw, guard, flush):
        """One clock: `entering` the s1 slot with its admit mark (the withdraw already applied).
        Returns the line's admissible samples cleared by the withdraw (pins cycles)."""
        cleared = []
        if flush:
            self.reset()
            return cleared
        line = self.line
        if withdraw:
            cleared = [entry.pin_cycle for entry in line[:guard] if entry.valid and entry.admit]
            line = [entry.withdrawn() for entry in line]
        self.s2 = entering if guard == 0 else line[guard - 1]
        self.line = [entering] + line[:-1]
        return cleared


class Window:
    """opah_baseline_window: the ring of 2^A samples in RAM_DEPTH words of two, the combining
    register, the read-ahead of the leaving samples (RAM read data, read register, odd register),
    the history registers for N = 0 and 1, the running sum S, the baseline b and the fill count.

    The RAM is never cleared (the macro tiles cannot be): each half word carries a tag (number of
    the capture or restart, admission index), so that a stale or never-written sample reaching S
    is caught (AssertionError). `trace` holds what the last clock did, for the specification's
    table."""

    def __init__(self, params):
        self.params = params
        self.ram = [None] * params.ram_depth     # ((tag, x) even, (tag, x) odd): kept at reset
        self.reset()

    def reset(self):
        self.restart()
        self.combine = None
        self.history1 = None
        self.history2 = None
        self.ram_data = None        # the wrapper's read data, held until the next read
        self.read_reg = None        # registered once more before the adder
        self.odd_reg = None
        self.read_last = 0
        self.trace = None

    def restart(self):
        """A capture or the gate's restart: count, sum and baseline to 0 (the window empty);
        the ring is kept."""
        self.count = 0
        self.full = 0
        self.sum = 0
        self.baseline = 0

    def step(self, admit, x, avg_log2, restart, epoch):
        """One clock (the s2 clock): admit the sample x when `admit`; a restart empties the
        window at the edge. Returns the admission's (index, leaving sample, its source) or
        None."""
        p = self.params
        a = p.avg_log2_max
        n = avg_log2
        self.trace = {"write": None, "read": None, "leave": None}
        # The read register takes the RAM's read data in the clock after a read.
        read_reg_next = self.ram_data if self.read_last else self.read_reg
        read_now = 0
        result = None
        if restart:
            self.restart()
        elif admit:
            k = self.count
            window = 1 << n
            if not self.full:
                leaving, source = 0, "empty"
            else:
                want = (epoch, k - window)
                if n == 0:
                    word, source = self.history1, "history1"
                elif n == 1:
                    word, source = self.history2, "history2"
                elif k % 2 == 0:
                    word, source = (self.read_reg[0] if self.read_reg else None), "read"
                else:
                    word, source = self.odd_reg, "odd"
                if word is None or word[0] != want:
                    raise AssertionError(f"leaving sample {word} from {source}, expected "
                                         f"admission {want}")
                leaving = word[1]
            new_sum = self.sum + x - leaving
            if to_signed(new_sum, p.s_w) != new_sum:
                raise AssertionError(f"S = {new_sum} beyond S_W")
            ring_index = k % p.ring_samples
            word_address = ring_index >> 1
            tagged = ((epoch, k), x)
            if k % 2 == 0:
                self.combine = tagged
            else:
                if self.combine is None or self.combine[0] != (epoch, k - 1):
                    raise AssertionError("combining register does not hold the even sample")
                self.ram[word_address] = (self.combine, tagged)
                self.trace["write"] = word_address
            if n >= 2 and k % 2 == 0 and k >= window - 2:
                read_address = ((k + 2 - window) % p.ring_samples) >> 1
                if self.trace["write"] is not None:
                    raise AssertionError("RAM read and write in the same clock")
                self.ram_data = self.ram[read_address]
                read_now = 1
                self.trace["read"] = read_address
            if n >= 2 and k % 2 == 0 and self.full:
                # The leaving sample of admission k + 1, before the next read replaces the word.
                self.odd_reg = self.read_reg[1] if self.read_reg else None
            self.history2 = self.history1
            self.history1 = tagged
            self.sum = new_sum
            self.baseline = new_sum << (a - n)
            self.count = k + 1
            self.full = int(self.count >= window)
            self.trace["leave"] = (leaving, source)
            result = (k, leaving, source)
        self.read_reg = read_reg_next
        self.read_last = read_now
        return result


def restore(params, x, full, baseline):
    """opah_baseline_restore: (out_data, out_sat). With the window full, x - b rounded half up
    (q = floor((x 2^A + 2^(A-1) - b) / 2^A), an arithmetic shift) and saturated; else x."""
    p = params
    if not full:
        return x, 0
    a = p.avg_log2_max
    total = (x << a) + (1 << (a - 1)) - baseline
    if to_signed(total, p.diff_w) != total:
        raise AssertionError(f"restore sum {total} wraps in DIFF_W")
    q = total >> a
    if q < p.data_min:
        return p.data_min, 1
    if q > p.data_max:
        return p.data_max, 1
    return q, 0


# ---------------------------------------------------------------------------------------------
# Cycle level: the whole block.


class InputSlot:
    """Slot s1: the input stage and the settings registers after the edge that ends a cycle."""

    __slots__ = ("valid", "trig", "data", "flush", "status_clear", "settings", "capture",
                 "pin_cycle")

    def __init__(self, valid=0, trig=0, data=0, flush=0, status_clear=0, settings=None,
                 capture=0, pin_cycle=None):
        self.valid = valid
        self.trig = trig
        self.data = data
        self.flush = flush
        self.status_clear = status_clear
        self.settings = settings or {name: 0 for name in SETTING_PINS}
        self.capture = capture
        self.pin_cycle = pin_cycle


class Block:
    """Cycle model of opah_baseline.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts
    it) and returns the outputs in that cycle: flop outputs after that edge, or reset values while
    rst_n is low. Then it advances the state over the edge that ends the cycle. A cycle with
    rst_n 0 and rst_n_pulse 1 is a reset pulse inside the cycle: everything resets at once and
    rst_n is high at the edge that ends it. After each step, `events` says what that clock
    did."""

    def __init__(self, params=None):
        self.params = params or Params()
        self.window = Window(self.params)
        self.gate = Gate(self.params)
        self.guard = Guard(self.params)
        self.cycle = -1
        self.epoch = 0
        self._reset_all()
        self.events = self._no_events()

    def _reset_all(self):
        self.sync_first = 0
        self.sync_out = 0
        self.first_clock = 1        # the pins of the first clock out of reset are captured
        self.s1 = InputSlot()
        self.working = Working()
        self.window.reset()
        self.gate.reset()
        self.guard.reset()
        self.out = {name: 0 for name in OUTPUT_PINS}

    @staticmethod
    def _no_events():
        return {"active": 0, "captured": None, "withdraw": None, "self_gate": 0, "held": None,
                "entered": None, "cleared": [], "decided": None, "admission": None,
                "output": None, "dropped": [], "discarded": None, "hold": 0, "trig_hold": 0,
                "shut": 0, "shut_restart": 0, "in_trig_hold": 0}

    def peek(self):
        return dict(self.out)

    def _pins(self, pins):
        p = self.params
        unknown = set(pins) - set(INPUT_PINS) - {RESET_PULSE}
        if unknown:
            raise KeyError(f"unknown pins {sorted(unknown)}")
        full = dict(PIN_DEFAULTS)
        full.update(pins)
        pulse = full.pop(RESET_PULSE, 0)
        if pulse not in (0, 1) or (pulse and full["rst_n"]):
            raise ValueError(f"{RESET_PULSE} = {pulse} in a cycle with rst_n {full['rst_n']}")
        widths = pin_widths(p)
        for name in INPUT_PINS:
            value = full[name]
            if name == "in_data":
                if not p.data_min <= value <= (1 << p.data_w) - 1:
                    raise ValueError(f"in_data = {value} does not fit DATA_W")
                full[name] = to_signed(value, p.data_w)
            elif not 0 <= value < (1 << widths[name]):
                raise ValueError(f"{name} = {value} does not fit its {widths[name]} bits")
        full[RESET_PULSE] = pulse
        return full

    def step(self, pins):
        pins = self._pins(pins)
        self.cycle += 1
        self.events = self._no_events()
        if not pins["rst_n"]:
            self._reset_all()
            if pins[RESET_PULSE]:
                # rst_n is high again at the edge that ends the cycle: the synchronizer's first
                # flop leaves reset there, its output two edges after rst_n rose.
                self.sync_first = 1
            return self.peek()
        outputs = self.peek()
        if self.sync_out:
            self.events["active"] = 1
            self._edge(pins)
        self.sync_out, self.sync_first = self.sync_first, 1
        return outputs

    def _edge(self, pins):
        p = self.params
        ev = self.events
        s1 = self.s1
        flush = s1.flush
        window = self.window

        # Settings: a capture in s1 is handed straight to the gate and the line in this clock.
        clamped = 0
        working = self.working
        if s1.capture:
            working, clamped = capture(p, **s1.settings)
            self.epoch += 1
            ev["captured"] = (working, clamped, s1.pin_cycle)
        if flush and s1.valid:
            raise AssertionError("a valid slot in a flush clock")
        if s1.flush:
            ev["discarded"] = s1.pin_cycle

        # Restore and window: the decision slot s2, from the window's registers of this clock.
        s2 = self.guard.s2
        full_now = window.full
        baseline_now = window.baseline
        out = self.out
        sat_set = 0
        if flush:
            ev["dropped"] = [entry.pin_cycle for entry in
                             [s2] + self.guard.line[:self.working.g] if entry.valid]
            out["out_valid"] = 0
            out["out_trig"] = 0
            out["out_admitted"] = 0
            out["restored_ok"] = 0
        elif s2.valid:
            data, sat = restore(p, s2.data, full_now, baseline_now)
            out["out_valid"] = 1
            out["out_data"] = data
            out["out_sat"] = sat
            out["out_trig"] = s2.trig
            out["out_admitted"] = s2.admit
            out["restored_ok"] = full_now
            sat_set = sat
            ev["output"] = {"pin_cycle": s2.pin_cycle, "guard": s2.guard, "data": data,
                            "sat": sat, "full": full_now, "baseline": baseline_now,
                            "x": s2.data, "admit": s2.admit, "trig": s2.trig}
        else:
            out["out_valid"] = 0
            out["out_trig"] = 0
            out["out_admitted"] = 0
            out["restored_ok"] = 0
        out["baseline_valid"] = full_now
        out["baseline_value"] = baseline_now
        admit_now = int(bool(s2.valid and s2.admit and not flush))

        # Gate: the s1 slot, with the window's registers of this clock. Its shut limit restarts
        # the window at this edge, as a flush does, and drops nothing.
        withdraw, admit, self_gate, held, restart = self.gate.step(
            s1.valid, s1.trig, s1.data, flush, working, full_now, baseline_now)
        if restart:
            if admit_now:
                raise AssertionError(f"the s2 slot of pins cycle {s2.pin_cycle} is admitted in "
                                     "the clock of a shut restart")
            self.epoch += 1
        admission = window.step(admit_now, s2.data, self.working.n, flush or restart,
                                self.epoch)
        if admission is not None:
            ev["admission"] = (admission, s2.pin_cycle, s2.data)

        # Admission line: the s1 slot enters with its admit mark.
        entering = Entry(s1.valid, s1.trig, admit, s1.data, s1.pin_cycle, working.g)
        ev["cleared"] = self.guard.step(entering, withdraw, working.g, flush)
        ev["hold"] = self.gate.hold
        ev["trig_hold"] = self.gate.trig_hold
        ev["shut"] = self.gate.shut
        ev["shut_restart"] = restart
        ev["in_trig_hold"] = self.gate.in_trig_hold
        if withdraw:
            ev["withdraw"] = {"pin_cycle": s1.pin_cycle, "trig": s1.trig, "self_gate": self_gate,
                              "valid": s1.valid, "in_hold": held}
        ev["self_gate"] = self_gate
        if s1.valid:
            ev["entered"] = (s1.pin_cycle, admit, held)
        ev["decided"] = self.guard.s2.pin_cycle if self.guard.s2.valid else None

        # Sticky flags: an event landing at this edge wins over the clear of this s1 clock.
        clear = s1.status_clear
        out["sat_sticky"] = 1 if sat_set else (0 if clear else out["sat_sticky"])
        out["config_error"] = 1 if clamped else (0 if clear else out["config_error"])
        if s1.capture:
            self.working = working

        # Input stage and settings registers.
        self.s1 = InputSlot(
            valid=int(bool(pins["in_valid"] and not pins["flush"])),
            trig=int(bool(pins["in_trig"] and not pins["flush"])),
            data=pins["in_data"] if pins["in_valid"] and not pins["flush"] else s1.data,
            flush=pins["flush"], status_clear=pins["status_clear"],
            settings={name: pins[name] for name in SETTING_PINS},
            capture=int(bool(self.first_clock or pins["flush"])), pin_cycle=self.cycle)
        self.first_clock = 0


def play(params, lines):
    """The outputs of every cycle for a list of pin dicts, and the events of every cycle."""
    block = Block(params)
    outputs = []
    events = []
    for line in lines:
        outputs.append(block.step(line))
        events.append(block.events)
    return outputs, events
