"""opah_pileup reference model: integer cycle model of the pile-up rejector, written from
doc/pileup.rst.

Block is the whole opah_pileup pin by pin, every output in every cycle: the reset release, the
input stage with the slots s1 and s2, the settings capture with its clamps, the inspection (age
of the last trigger, pre flag, veto hold-off, dead), the record line with its bypass for POST 0,
the decide unit (restart mask, stamp count R, decision registers), the six saturating counters
and config_error. The trigger-list reading it is checked against lives in check_model.py.
"""


def clog2(value):
    return (value - 1).bit_length()


def to_unsigned(value, width):
    return value & ((1 << width) - 1)


class Params:
    """Block parameters and the specification's derived constants."""

    def __init__(self, window_max=1023, holdoff_max=1023, count_w=32, time_w=48):
        legal = (1 <= window_max <= 1023 and 1 <= holdoff_max <= 1023 and 1 <= count_w <= 32
                 and 2 <= time_w <= 64)
        if not legal:
            raise ValueError("parameter set outside the specification's legal range")
        self.window_max = window_max
        self.holdoff_max = holdoff_max
        self.count_w = count_w
        self.time_w = time_w
        self.window_pin_w = clog2(window_max + 1) + 1
        self.holdoff_pin_w = clog2(holdoff_max + 1) + 1
        self.window_w = clog2(window_max + 1)
        self.holdoff_w = clog2(holdoff_max + 1)
        self.line_depth = window_max + 1
        self.line_addr_w = clog2(self.line_depth)
        self.record_w = 4
        self.decision_lat = 4
        self.count_max = (1 << count_w) - 1
        self.time_mod = 1 << time_w

    def generics(self):
        return {"WINDOW_MAX": self.window_max, "HOLDOFF_MAX": self.holdoff_max,
                "COUNT_W": self.count_w, "TIME_W": self.time_w}

    def __repr__(self):
        return "Params(" + ", ".join(f"{name}={value}" for name, value in
                                     self.generics().items()) + ")"


DEFAULT = Params()
REDUCED = Params(window_max=15, holdoff_max=15, count_w=6, time_w=48)

INPUT_PINS = ("rst_n", "in_trig", "veto", "flush", "status_clear", "counters_clear",
              "time_clear", "pre_window", "post_window", "veto_holdoff")
OUTPUT_PINS = ("decision_valid", "decision_pileup", "decision_vetoed", "decision_stamp",
               "real_time", "live_time", "trig_count", "accepted_count", "pileup_count",
               "vetoed_count", "config_error")
SETTING_PINS = ("pre_window", "post_window", "veto_holdoff")
COUNTERS = ("real_time", "live_time", "trig_count", "accepted_count", "pileup_count",
            "vetoed_count")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1
# Not a pin: set in a line whose rst_n is 0 when rst_n is low only between the two edges of that
# cycle (it falls after the edge that starts the cycle and rises before the edge that ends it).
RESET_PULSE = "rst_n_pulse"


def pin_widths(params):
    """Port widths of the inputs and the outputs, in vector order (the port table's)."""
    p = params
    inputs = [("rst_n", 1), ("in_trig", 1), ("veto", 1), ("flush", 1), ("status_clear", 1),
              ("counters_clear", 1), ("time_clear", 1), ("pre_window", p.window_pin_w),
              ("post_window", p.window_pin_w), ("veto_holdoff", p.holdoff_pin_w)]
    outputs = [("decision_valid", 1), ("decision_pileup", 1), ("decision_vetoed", 1),
               ("decision_stamp", p.time_w)]
    outputs += [(name, p.count_w) for name in COUNTERS]
    outputs += [("config_error", 1)]
    return inputs, outputs


class Work:
    """The working set: the captured, clamped PRE, POST and HOLDOFF."""

    __slots__ = ("pre", "post", "holdoff")

    def __init__(self, pre, post, holdoff):
        self.pre = pre
        self.post = post
        self.holdoff = holdoff

    def __eq__(self, other):
        return (self.pre, self.post, self.holdoff) == (other.pre, other.post, other.holdoff)

    def __repr__(self):
        return f"Work(pre={self.pre}, post={self.post}, holdoff={self.holdoff})"


def capture(params, settings):
    """The working set from the setting pins of a capture, and whether it clamped."""
    p = params
    work = Work(pre=min(settings["pre_window"], p.window_max),
                post=min(settings["post_window"], p.window_max),
                holdoff=min(settings["veto_holdoff"], p.holdoff_max))
    error = int(work.pre != settings["pre_window"] or work.post != settings["post_window"]
                or work.holdoff != settings["veto_holdoff"])
    return work, error


def sat_counter(value, incr, clear, top):
    """opah_sat_counter: an increment in the clearing clock wins and reads 1; stops at top."""
    if incr and clear:
        return 1
    if incr:
        return min(value + 1, top)
    if clear:
        return 0
    return value


class Slot:
    """One pipeline slot: the registered pins of one clock. `active` is 0 for the reset value
    (the slot that enters s2 in the first clock out of reset holds no pins clock). `restart`
    marks the first registered clock and every flush clock; `stamp` is T of the pins clock,
    registered only on a restart; `pin_cycle` is bookkeeping only."""

    __slots__ = ("active", "trig", "veto", "restart", "counters_clear", "status_clear",
                 "tclear", "stamp", "pin_cycle")

    def __init__(self, active=0, trig=0, veto=0, restart=0, counters_clear=0, status_clear=0,
                 tclear=0, stamp=None, pin_cycle=None):
        self.active = active
        self.trig = trig
        self.veto = veto
        self.restart = restart
        self.counters_clear = counters_clear
        self.status_clear = status_clear
        self.tclear = tclear
        self.stamp = stamp
        self.pin_cycle = pin_cycle


class Record:
    """One record of the line: {trig, pre, dead, tclear}; `pin_cycle` is bookkeeping only."""

    __slots__ = ("trig", "pre", "dead", "tclear", "pin_cycle")

    def __init__(self, trig, pre, dead, tclear, pin_cycle):
        self.trig = trig
        self.pre = pre
        self.dead = dead
        self.tclear = tclear
        self.pin_cycle = pin_cycle


class Block:
    """Cycle model of opah_pileup.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts
    it) and returns the outputs in that cycle: flop outputs after that edge, or reset values while
    rst_n is low. Then it advances the state over the edge that ends the cycle. A cycle with
    rst_n 0 and rst_n_pulse 1 is a reset pulse inside the cycle: everything resets at once and
    rst_n is high at the edge that ends it. After each step, `events` says what the clock did
    (bookkeeping for the checks and the summaries)."""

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
        self.first_clock = 1        # the pins of the first registered clock are captured
        self.time_q = 0
        self.s1 = Slot()
        self.s1_settings = {name: 0 for name in SETTING_PINS}
        self.s1_capture = 0
        self.s2 = Slot()
        self.work = None            # loaded before the first active slot reaches s2
        # Inspection.
        self.age = p.window_max
        self.holdoff = 0
        # Record line: the RAM keeps no reset value the design relies on; None = never written
        # since reset (reading it into a real record is an error of the model).
        self.ram = [None] * p.line_depth
        self.wp = 0
        self.bypass = None
        self.s3 = None              # (record, post flag) read in the previous clock
        # Decide.
        self.started = 0
        self.blank = 0
        self.count_r = 0
        self.decision_valid = 0
        self.decision_pileup = 0
        self.decision_vetoed = 0
        self.decision_stamp = 0
        self.counters = {name: 0 for name in COUNTERS}
        self.config_error = 0

    @staticmethod
    def _no_events():
        return {"active": 0, "inspected": None, "restart": None, "read": None, "decided": None,
                "masked": None, "captured": None}

    def peek(self):
        """Outputs of the current cycle if rst_n stays high (none depends on an input pin)."""
        outputs = {
            "decision_valid": self.decision_valid,
            "decision_pileup": self.decision_pileup,
            "decision_vetoed": self.decision_vetoed,
            "decision_stamp": self.decision_stamp,
            "config_error": self.config_error,
        }
        outputs.update(self.counters)
        return outputs

    def stamp_now(self):
        """T of the current cycle (the stamp a trigger on the pins now gets)."""
        return self.time_q

    # --- pins ------------------------------------------------------------------------------

    def _pins(self, pins):
        unknown = set(pins) - set(INPUT_PINS) - {RESET_PULSE}
        if unknown:
            raise KeyError(f"unknown pins {sorted(unknown)}")
        full = dict(PIN_DEFAULTS)
        full.update(pins)
        pulse = full.pop(RESET_PULSE, 0)
        if pulse not in (0, 1) or (pulse and full["rst_n"]):
            raise ValueError(f"{RESET_PULSE} = {pulse} in a cycle with rst_n {full['rst_n']}")
        widths = dict(pin_widths(self.params)[0])
        for name in INPUT_PINS:
            value = full[name]
            if not 0 <= value <= (1 << widths[name]) - 1:
                raise ValueError(f"{name} = {value} does not fit {widths[name]} bits")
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

    def _edge(self, pins):
        p = self.params
        ev = self.events
        s1, s2 = self.s1, self.s2
        work = self.work
        if s2.active and work is None:
            raise AssertionError("a slot reached s2 before any capture")

        # Decide (s3): the record read in the previous clock with its post flag, judged with
        # the mask registers at the start of the clock.
        real = bool(self.started and self.blank == 0)
        valid = pileup = vetoed = 0
        if real:
            if self.s3 is None or self.s3[0] is None:
                raise AssertionError("a real record read from a line entry never written")
            record, post = self.s3
            valid = record.trig
            vetoed = int(bool(valid and record.dead))
            pileup = int(bool(valid and not record.dead and (record.pre or post)))
            if valid:
                ev["decided"] = {"pin_cycle": record.pin_cycle, "pre": record.pre, "post": post,
                                 "dead": record.dead, "stamp": self.count_r}
        elif self.s3 is not None:
            ev["masked"] = None if self.s3[0] is None else self.s3[0].pin_cycle
        started, blank, count_r = self.started, self.blank, self.count_r
        if s2.active and s2.restart:
            started, blank, count_r = 1, work.post, s2.stamp
        elif self.started and not real:
            blank = self.blank - 1
        elif real:
            count_r = 0 if self.s3[0].tclear else (self.count_r + 1) % p.time_mod
        self.decision_valid = valid
        if valid:
            self.decision_pileup, self.decision_vetoed = pileup, vetoed
            self.decision_stamp = self.count_r
        self.started, self.blank, self.count_r = started, blank, count_r

        # Inspect and the record line (s2).
        s3_next = None
        live = 0
        if s2.active:
            prev_age = p.window_max if s2.restart else self.age
            pre = int(bool(s2.trig and prev_age < work.pre))
            dead = int(bool(s2.veto or self.holdoff > 0))
            age_next = 0 if s2.trig else min(prev_age + 1, p.window_max)
            if s2.veto:
                holdoff_next = work.holdoff
            else:
                holdoff_next = self.holdoff - 1 if self.holdoff > 0 else 0
            record = Record(s2.trig, pre, dead, s2.tclear, s2.pin_cycle)
            if work.post >= 1:
                address = (self.wp - work.post) % p.line_depth
                if address == self.wp:
                    raise AssertionError("the line reads the address it writes")
                read = self.ram[address]
                post = int(age_next < work.post)
            else:
                read = record           # the bypass register, loaded with this write
                post = 0
            self.ram[self.wp] = record
            self.bypass = record
            self.wp = (self.wp + 1) % p.line_depth
            s3_next = (read, post)
            ev["inspected"] = {"pin_cycle": s2.pin_cycle, "trig": s2.trig, "pre": pre,
                               "dead": dead, "age_before": prev_age,
                               "holdoff_before": self.holdoff, "restart": s2.restart,
                               "post_setting": work.post}
            self.age, self.holdoff = age_next, holdoff_next
            live = int(not dead)
            ev["read"] = None if read is None else {"pin_cycle": read.pin_cycle, "post": post}
            if s2.restart:
                ev["restart"] = {"pin_cycle": s2.pin_cycle, "post": work.post,
                                 "stamp": s2.stamp}
        self.s3 = s3_next

        # Counters: the time counters with the s2 slot, the trigger counters with the decision;
        # the clear travels with the s2 slot.
        clear = int(bool(s2.active and s2.counters_clear))
        incr = {"real_time": s2.active, "live_time": live, "trig_count": valid,
                "accepted_count": int(bool(valid and not pileup and not vetoed)),
                "pileup_count": pileup, "vetoed_count": vetoed}
        for name in COUNTERS:
            self.counters[name] = sat_counter(self.counters[name], incr[name], clear,
                                              p.count_max)

        # Settings: a capture in s1 loads the working set at this edge; a clamp in the
        # clearing slot wins.
        capture_error = 0
        if self.s1_capture:
            self.work, capture_error = capture(p, self.s1_settings)
            ev["captured"] = (self.work, capture_error)
        self.config_error = 1 if capture_error else (0 if s1.status_clear else self.config_error)

        # Input stage, settings registers and time base.
        restart = int(bool(self.first_clock or pins["flush"]))
        self.s2 = s1
        self.s1 = Slot(active=1, trig=int(bool(pins["in_trig"] and not pins["flush"])),
                       veto=pins["veto"], restart=restart,
                       counters_clear=pins["counters_clear"], status_clear=pins["status_clear"],
                       tclear=pins["time_clear"], stamp=self.time_q if restart else None,
                       pin_cycle=self.cycle)
        self.s1_settings = {name: pins[name] for name in SETTING_PINS}
        self.s1_capture = restart
        self.first_clock = 0
        self.time_q = 0 if pins["time_clear"] else (self.time_q + 1) % p.time_mod
