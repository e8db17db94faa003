"""opah_cfd reference model: integer cycle model of the constant-fraction timing discriminator,
written from doc/cfd.rst.

Block is the whole opah_cfd pin by pin, every output in every cycle: the input stage and the
slots s1 and s2, the settings capture with its clamps, the delay register, the signal c(n), the
arming state table, the pipelined non-restoring divider stage by stage and the event line. The
sample-level reading it is checked against lives in check_model.py.
"""

WAIT, READY, ARMED = "WAIT", "READY", "ARMED"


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

    def __init__(self, data_w=16, delay_max=32, fraction_w=8, fine_w=10, window_max=255,
                 missed_w=16, time_w=48):
        legal = (4 <= data_w <= 16 and 1 <= delay_max <= 64 and 1 <= fraction_w <= 12
                 and 1 <= fine_w <= 16 and 1 <= window_max <= 1023 and 1 <= missed_w <= 32
                 and 2 <= time_w <= 64)
        if not legal:
            raise ValueError("parameter set outside the specification's legal range")
        self.data_w = data_w
        self.delay_max = delay_max
        self.fraction_w = fraction_w
        self.fine_w = fine_w
        self.window_max = window_max
        self.missed_w = missed_w
        self.time_w = time_w
        self.delay_pin_w = clog2(delay_max + 1) + 1
        self.window_pin_w = clog2(window_max + 1) + 1
        self.window_cnt_w = clog2(window_max + 1)
        self.level_w = data_w + 2
        self.c_w = data_w + fraction_w + 1
        self.den_w = self.c_w
        self.rem_w = self.c_w + 1
        self.booth_digits = (fraction_w + 2) // 2
        self.tree_rows = self.booth_digits + 3
        self.trig_latency = 3
        self.time_latency = fine_w
        self.data_min = -(1 << (data_w - 1))
        self.data_max = (1 << (data_w - 1)) - 1
        self.fraction_one = 1 << fraction_w
        self.fine_one = 1 << fine_w
        self.missed_max = (1 << missed_w) - 1
        # Extremes of c over every x'(n), x'(n-D) and code k (Number formats).
        self.c_max = (self.fraction_one - 1) * self.data_max - self.fraction_one * self.data_min
        self.c_min = (self.fraction_one - 1) * self.data_min - self.fraction_one * self.data_max

    def generics(self):
        return {"DATA_W": self.data_w, "DELAY_MAX": self.delay_max,
                "FRACTION_W": self.fraction_w, "FINE_W": self.fine_w,
                "WINDOW_MAX": self.window_max, "MISSED_W": self.missed_w, "TIME_W": self.time_w}

    def __repr__(self):
        return "Params(" + ", ".join(f"{name}={value}" for name, value in
                                     self.generics().items()) + ")"


DEFAULT = Params()
REDUCED = Params(data_w=8, delay_max=4, fraction_w=4, fine_w=4, window_max=15, missed_w=4,
                 time_w=48)

INPUT_PINS = ("rst_n", "in_valid", "in_data", "flush", "status_clear", "time_clear",
              "cfd_delay", "cfd_fraction", "cfd_negative", "arm_threshold", "arm_hysteresis",
              "cross_window")
OUTPUT_PINS = ("cfd_trig", "time_valid", "time_coarse", "time_fine", "time_gap", "cfd_missed",
               "missed_count", "config_error")
SETTING_PINS = ("cfd_delay", "cfd_fraction", "cfd_negative", "arm_threshold", "arm_hysteresis",
                "cross_window")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1
# Not a pin: set in a line whose rst_n is 0 when rst_n is low only between the two edges of that
# cycle (it falls after the edge that starts the cycle and rises before the edge that ends it).
RESET_PULSE = "rst_n_pulse"


def pin_widths(params):
    """Port widths of the inputs and the outputs, in vector order."""
    p = params
    return ([("rst_n", 1), ("in_valid", 1), ("in_data", p.data_w), ("flush", 1),
             ("status_clear", 1), ("time_clear", 1), ("cfd_delay", p.delay_pin_w),
             ("cfd_fraction", p.fraction_w), ("cfd_negative", 1), ("arm_threshold", p.data_w),
             ("arm_hysteresis", p.data_w), ("cross_window", p.window_pin_w)],
            [("cfd_trig", 1), ("time_valid", 1), ("time_coarse", p.time_w),
             ("time_fine", p.fine_w), ("time_gap", 1), ("cfd_missed", 1),
             ("missed_count", p.missed_w), ("config_error", 1)])


SIGNED_PINS = ("in_data", "arm_threshold")


# ---------------------------------------------------------------------------------------------
# Settings and the divider, also used by the model's own checks.


class Work:
    """The working set: the clamped, captured settings and the re-arm level L = thr - hyst."""

    __slots__ = ("delay", "fraction", "negative", "threshold", "hysteresis", "level", "window")

    def __init__(self, **fields):
        for name in self.__slots__:
            setattr(self, name, fields[name])

    def __repr__(self):
        return "Work(" + ", ".join(f"{name}={getattr(self, name)}"
                                   for name in self.__slots__) + ")"


def capture(params, settings):
    """The working set from the setting pins of a capture, and whether it clamped."""
    p = params
    delay = min(max(settings["cfd_delay"], 1), p.delay_max)
    window = min(max(settings["cross_window"], 1), p.window_max)
    threshold = settings["arm_threshold"]
    hysteresis = settings["arm_hysteresis"]
    level = threshold - hysteresis
    if to_signed(level, p.level_w) != level:
        raise AssertionError(f"re-arm level {level} wraps in LEVEL_W bits")
    work = Work(delay=delay, fraction=settings["cfd_fraction"], negative=settings["cfd_negative"],
                threshold=threshold, hysteresis=hysteresis, level=level, window=window)
    error = int(delay != settings["cfd_delay"] or window != settings["cross_window"])
    return work, error


def divider_stage(params, stage, entry):
    """One stage of the non-restoring divider.

    Stage 1 takes the input register (a, c(n)); later stages take (r, d, bits). Returns
    (r_j, d, bits so far). The partial remainder is kept modulo 2^REM_W, as the register holds it,
    and must equal the exact value."""
    p = params
    if stage == 1:
        a, c_now = entry
        if not (a > 0 >= c_now):
            raise AssertionError(f"divider input a = {a}, c(n) = {c_now} not a crossing")
        divisor = a - c_now
        if not 0 < divisor < (1 << p.den_w):
            raise AssertionError(f"divisor {divisor} outside DEN_W bits")
        remainder, bits = c_now, 0      # r_0 = c(n) = a - d; its bit was used by the coarse choice
    else:
        remainder, divisor, bits = entry
    exact = 2 * remainder - divisor if remainder >= 0 else 2 * remainder + divisor
    held = to_signed(exact, p.rem_w)
    if held != exact or not -divisor <= exact < divisor:
        raise AssertionError(f"partial remainder {exact} outside [-d, d) or REM_W bits")
    return held, divisor, (bits << 1) | int(held >= 0)


def divide(params, a, c_now):
    """time_fine of one division run through every stage; with the stage values
    [(r_j, q_j)] for j = 0 .. FINE_W."""
    stages = [(c_now, int(c_now >= 0))]
    entry = (a, c_now)
    for stage in range(1, params.fine_w + 1):
        entry = divider_stage(params, stage, entry)
        stages.append((entry[0], entry[2] & 1))
    return entry[2], stages


# ---------------------------------------------------------------------------------------------
# Cycle level: the whole block.


class Slot:
    """One pipeline slot: valid (in_valid and not flush), flush, clear (status_clear), data and
    stamp (only meaningful with valid), and the pins cycle of its sample for bookkeeping."""

    __slots__ = ("valid", "flush", "clear", "data", "stamp", "pin_cycle")

    def __init__(self, valid=0, flush=0, clear=0, data=None, stamp=None, pin_cycle=None):
        self.valid = valid
        self.flush = flush
        self.clear = clear
        self.data = data
        self.stamp = stamp
        self.pin_cycle = pin_cycle


class Block:
    """Cycle model of opah_cfd.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts
    it) and returns the outputs in that cycle: flop outputs after that edge, or reset values while
    rst_n is low. Then it advances the state over the edge that ends the cycle. A cycle with
    rst_n 0 and rst_n_pulse 1 is a reset pulse inside the cycle: everything resets at once and
    rst_n is high at the edge that ends it. After each step, `events` says what happened in that
    cycle (for the cases' bookkeeping and the checks)."""

    def __init__(self, params=None):
        self.params = params or Params()
        self.cycle = -1
        self._reset_all()
        self.events = self._no_events()

    # --- state -----------------------------------------------------------------------------

    def _reset_all(self):
        p = self.params
        self.sync_first = 0
        self.sync_out = 0
        self.first_clock = 1        # the pins of the first clock out of reset are captured
        self.time_q = 0
        self.s1 = Slot()
        self.s1_settings = {name: 0 for name in SETTING_PINS}
        self.s1_capture = 0
        self.s2 = Slot()
        self.work = None            # loaded before any sample reaches s2
        self.delay_reg = [0] * p.delay_max
        self.state = WAIT
        self.window_m = 0
        self.c_prev = 0
        self.last_stamp = 0         # stamp of the last valid sample in s2
        self.last_pin_cycle = None  # its pins cycle (bookkeeping only)
        self.prev_s2_valid = 0
        self.cfd_trig = 0
        self.divider = [None] * p.fine_w    # input register, then stages 1 .. FINE_W-1
        self.line = [None] * p.fine_w       # event line aligned with the divider
        self.time_valid = 0
        self.time_coarse = 0
        self.time_fine = 0
        self.time_gap = 0
        self.cfd_missed = 0
        self.missed_count = 0
        self.config_error = 0

    @staticmethod
    def _no_events():
        return {"active": 0, "judged": None, "arm": None, "crossing": None, "miss": None,
                "flush_state": None, "flush_sample": None, "captured": None}

    def peek(self):
        """Outputs of the current cycle if rst_n stays high (none depends on an input pin)."""
        return {
            "cfd_trig": self.cfd_trig,
            "time_valid": self.time_valid,
            "time_coarse": self.time_coarse,
            "time_fine": self.time_fine,
            "time_gap": self.time_gap,
            "cfd_missed": self.cfd_missed,
            "missed_count": self.missed_count,
            "config_error": self.config_error,
        }

    def stamp_now(self):
        """T of the current cycle (the stamp a sample on the pins now gets)."""
        return self.time_q

    # --- pins ------------------------------------------------------------------------------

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
        widths = dict(pin_widths(p)[0])
        for name in INPUT_PINS:
            value = full[name]
            width = widths[name]
            if name in SIGNED_PINS:
                if not -(1 << (width - 1)) <= value <= (1 << width) - 1:
                    raise ValueError(f"{name} = {value} does not fit {width} bits")
                full[name] = to_signed(value, width)
            elif not 0 <= value <= (1 << width) - 1:
                raise ValueError(f"{name} = {value} does not fit {width} bits")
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

    # --- one clock edge --------------------------------------------------------------------

    def _polarity(self, value):
        if self.work.negative:
            return min(-value, self.params.data_max)
        return value

    def _edge(self, pins):
        p = self.params
        ev = self.events
        s1 = self.s1
        s2 = self.s2

        # Slot s2: the signal and the arming decision, from the state at the start of the clock
        # and the working set loaded at an earlier edge.
        crossing = None
        miss = 0
        state, window_m, c_prev = self.state, self.window_m, self.c_prev
        delay_reg, last_stamp, last_pin = self.delay_reg, self.last_stamp, self.last_pin_cycle
        if s2.valid:
            work = self.work
            if work is None:
                raise AssertionError("a sample reached s2 before any capture")
            x_now = self._polarity(s2.data)
            x_delayed = self.delay_reg[work.delay - 1]
            c_now = work.fraction * x_now - (x_delayed << p.fraction_w)
            if not p.c_min <= c_now <= p.c_max or to_signed(c_now, p.c_w) != c_now:
                raise AssertionError(f"c(n) = {c_now} outside its range")
            ev["judged"] = {"pin_cycle": s2.pin_cycle, "x": x_now, "x_delayed": x_delayed,
                            "c": c_now, "state": self.state, "m": self.window_m}
            if self.state == WAIT:
                if x_now < work.level:
                    state = READY
            elif self.state == READY:
                if x_now >= work.threshold:
                    state, window_m = ARMED, 0
                    ev["arm"] = s2.pin_cycle
            elif self.c_prev > 0 >= c_now:
                state = WAIT
                coarse = s2.stamp if c_now == 0 else self.last_stamp
                crossing = {"pin_cycle": s2.pin_cycle, "prev_pin_cycle": self.last_pin_cycle,
                            "a": self.c_prev, "c": c_now, "coarse": coarse,
                            "gap": int(not self.prev_s2_valid)}
                ev["crossing"] = crossing
            elif self.window_m + 1 == work.window:
                state = WAIT
                miss = 1
                ev["miss"] = s2.pin_cycle
            else:
                window_m = self.window_m + 1
            c_prev = c_now
            delay_reg = [x_now] + self.delay_reg[:-1]
            last_stamp, last_pin = s2.stamp, s2.pin_cycle
        if s2.flush:
            ev["flush_state"] = self.state
            state, window_m, c_prev = WAIT, 0, 0
            delay_reg = [0] * p.delay_max
        self.state, self.window_m, self.c_prev = state, window_m, c_prev
        self.delay_reg, self.last_stamp, self.last_pin_cycle = delay_reg, last_stamp, last_pin
        self.prev_s2_valid = s2.valid
        self.cfd_trig = int(crossing is not None)

        # Status of the s2 slot: a miss in the clearing slot wins.
        self.cfd_missed = 1 if miss else (0 if s2.clear else self.cfd_missed)
        if miss:
            self.missed_count = 1 if s2.clear else min(self.missed_count + 1, p.missed_max)
        elif s2.clear:
            self.missed_count = 0

        # Divider and event line: every register moves on by one stage each clock; the last
        # stage loads the quotient register with the line's output register.
        last = self.divider[-1]
        if last is not None:
            self.time_fine = divider_stage(p, p.fine_w, last)[2]
        out_entry = self.line[-1]
        self.time_valid = int(out_entry is not None)
        if out_entry is not None:
            if last is None:
                raise AssertionError("event line and divider out of step")
            self.time_coarse, self.time_gap = out_entry
        stages = [None] * p.fine_w
        for stage in range(1, p.fine_w):
            entry = self.divider[stage - 1]
            stages[stage] = None if entry is None else divider_stage(p, stage, entry)
        self.line = [None] + self.line[:-1]
        if crossing is not None:
            stages[0] = (crossing["a"], crossing["c"])
            self.line[0] = (crossing["coarse"], crossing["gap"])
        self.divider = stages

        # Settings: a capture in s1 loads the working set at this edge.
        capture_error = 0
        if self.s1_capture:
            self.work, capture_error = capture(p, self.s1_settings)
            ev["captured"] = (self.work, capture_error)
        self.config_error = 1 if capture_error else (0 if s1.clear else self.config_error)

        # Input stage, settings registers and time base.
        if pins["flush"] and pins["in_valid"]:
            ev["flush_sample"] = self.cycle
        valid = int(bool(pins["in_valid"] and not pins["flush"]))
        self.s2 = s1
        self.s1 = Slot(valid=valid, flush=pins["flush"], clear=pins["status_clear"],
                       data=pins["in_data"] if valid else None,
                       stamp=self.time_q if valid else None,
                       pin_cycle=self.cycle if valid else None)
        self.s1_settings = {name: pins[name] for name in SETTING_PINS}
        self.s1_capture = int(bool(self.first_clock or pins["flush"]))
        self.first_clock = 0
        self.time_q = 0 if pins["time_clear"] else to_unsigned(self.time_q + 1, p.time_w)
