"""opah_readout reference model: integer cycle model of the readout buffer, written from
doc/readout.rst.

Block is the whole opah_readout pin by pin, every output in every cycle. It keeps the ring as an
array of BUF_SAMPLES samples and reads the stream's sample words back from it, so a window that
the write pointer overran would show in the data. The sample-level truth that it is checked
against lives in check_model.py.
"""

from collections import deque

MARKER = 0xA
LEN_W = 11
TRIG_COUNT_MAX = 255
HEADER_WORDS = 3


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

    def __init__(self, data_w=16, buf_samples=2048, pre_max=255, post_max=767, max_event=1024,
                 desc_depth=16, count_w=32, time_w=48):
        legal = (2 <= data_w <= 16 and buf_samples >= 4 and buf_samples & (buf_samples - 1) == 0
                 and desc_depth >= 1 and desc_depth & (desc_depth - 1) == 0
                 and pre_max >= 0 and post_max >= 0 and max_event <= 2047
                 and pre_max + 1 + post_max <= max_event and buf_samples >= 2 * max_event
                 and count_w >= 1 and 33 <= time_w <= 64)
        if not legal:
            raise ValueError("parameter set outside the specification's legal range")
        self.data_w = data_w
        self.buf_samples = buf_samples
        self.pre_max = pre_max
        self.post_max = post_max
        self.max_event = max_event
        self.desc_depth = desc_depth
        self.count_w = count_w
        self.time_w = time_w
        self.setting_w = clog2(max_event) + 1
        self.addr_w = clog2(buf_samples)
        self.len_w = LEN_W
        self.count_max = (1 << count_w) - 1
        self.data_min = -(1 << (data_w - 1))
        self.data_max = (1 << (data_w - 1)) - 1
        # Push of a trigger sample on the pins to the first header word on the pins, buffer empty,
        # out_ready high, in_valid high through the post part.
        self.latency_offset = 4

    def generics(self):
        return {"DATA_W": self.data_w, "BUF_SAMPLES": self.buf_samples, "PRE_MAX": self.pre_max,
                "POST_MAX": self.post_max, "MAX_EVENT": self.max_event,
                "DESC_DEPTH": self.desc_depth, "COUNT_W": self.count_w, "TIME_W": self.time_w}

    def words_per_event(self, length):
        return HEADER_WORDS + (length + 1) // 2

    def __repr__(self):
        return "Params(" + ", ".join(f"{name}={value}" for name, value in
                                     self.generics().items()) + ")"


DEFAULT = Params()
REDUCED = Params(data_w=8, buf_samples=64, pre_max=7, post_max=15, max_event=32, desc_depth=4,
                 count_w=4, time_w=48)


# ---------------------------------------------------------------------------------------------
# Stream words.


def header_word(length, truncated, short, trig_count):
    if not 1 <= length < (1 << LEN_W):
        raise ValueError(f"event length {length} outside 1 .. 2047")
    return ((MARKER << 28) | (int(bool(truncated)) << 27) | (int(bool(short)) << 26)
            | (min(trig_count, TRIG_COUNT_MAX) << 18) | length)


def stamp_words(params, stamp):
    stamp = to_unsigned(stamp, params.time_w)
    return stamp >> 32, stamp & 0xFFFFFFFF


def sample_half(params, sample):
    """A sample sign-extended from DATA_W to one 16-bit half of a stream word."""
    return to_unsigned(to_signed(sample, params.data_w), 16)


def sample_words(params, samples):
    """Samples two a word, sample 2k in [15:0], 2k+1 in [31:16], odd tail's upper half zero."""
    words = []
    for index in range(0, len(samples), 2):
        low = sample_half(params, samples[index])
        high = sample_half(params, samples[index + 1]) if index + 1 < len(samples) else 0
        words.append((high << 16) | low)
    return words


def event_words(params, length, truncated, short, trig_count, stamp, samples):
    """The stream of one event: (data, last) per word."""
    if len(samples) != length:
        raise ValueError("sample count differs from the event length")
    high, low = stamp_words(params, stamp)
    data = [header_word(length, truncated, short, trig_count), high, low]
    data += sample_words(params, samples)
    return [(word, int(index == len(data) - 1)) for index, word in enumerate(data)]


def decode_stream(params, words):
    """Split a list of accepted (data, last) words into events.

    Returns (events, leftover): each event a dict with length, truncated, short, trig_count,
    stamp, samples (signed DATA_W values as sign-extended in the stream), words and the problems
    found in it (marker, last flag, padding, sign extension)."""
    events = []
    index = 0
    while index < len(words):
        header = words[index][0]
        length = header & ((1 << LEN_W) - 1)
        problems = []
        if header >> 28 != MARKER:
            problems.append(f"marker {header >> 28:x}")
        if (header >> 11) & 0x7F:
            problems.append("header bits 17:11 not zero")
        total = params.words_per_event(max(length, 1))
        chunk = words[index:index + total]
        if len(chunk) < total:
            return events, words[index:]
        lasts = [last for _, last in chunk]
        if lasts != [0] * (total - 1) + [1]:
            problems.append(f"out_last pattern {lasts}")
        high, low = chunk[1][0], chunk[2][0]
        if high >> (params.time_w - 32):
            problems.append("stamp high word has bits above TIME_W")
        samples = []
        for position in range(length):
            word = chunk[HEADER_WORDS + position // 2][0]
            half = (word >> (16 * (position % 2))) & 0xFFFF
            value = to_signed(half, 16)
            if not params.data_min <= value <= params.data_max:
                problems.append(f"sample {position} not a sign-extended DATA_W value")
            samples.append(value)
        if length % 2 and chunk[-1][0] >> 16:
            problems.append("upper half of the odd last word not zero")
        events.append({
            "length": length,
            "truncated": (header >> 27) & 1,
            "short": (header >> 26) & 1,
            "trig_count": (header >> 18) & 0xFF,
            "stamp": (high << 32) | low,
            "samples": samples,
            "words": len(chunk),
            "problems": problems,
        })
        index += total
    return events, []


# ---------------------------------------------------------------------------------------------
# Cycle level: the whole block.

# rst_pulse is not a port: 1 in a cycle with rst_n low says that rst_n falls after the cycle's
# falling clock edge and rises again before the rising edge that ends it, so that it is high at
# every rising edge.
INPUT_PINS = ("rst_n", "rst_pulse", "in_valid", "in_data", "in_trig", "flush", "status_clear",
              "time_clear", "window_pre", "window_post", "out_ready")
OUTPUT_PINS = ("out_valid", "out_data", "out_last", "overflow", "config_error", "trig_orphan",
               "events_stored", "events_dropped")
PIN_DEFAULTS = {name: 0 for name in INPUT_PINS}
PIN_DEFAULTS["rst_n"] = 1


class Event:
    """An event of the window tracker: its descriptor and what the model knows about its origin.

    start is a sample index counted from the last reset (the ring address is start modulo
    BUF_SAMPLES)."""

    __slots__ = ("start", "end", "stamp", "trig_count", "truncated", "short_history",
                 "trigger_sample", "trigger_cycle", "open_cycle", "close_cycle", "header_cycle",
                 "serial")

    def __init__(self, **fields):
        for name in self.__slots__:
            setattr(self, name, fields.get(name))

    @property
    def length(self):
        return self.end - self.start + 1

    def __repr__(self):
        return (f"Event(start={self.start}, length={self.length}, stamp={self.stamp}, "
                f"trig_count={self.trig_count}, truncated={self.truncated}, "
                f"short={self.short_history})")


class Slot:
    """Slot s1: the pins of one cycle as the input stage and the settings unit register them at
    the edge that ends it (capture: these settings pins are the ones to capture)."""

    __slots__ = ("valid", "trig", "data", "stamp", "flush", "status_clear", "orphan", "pre",
                 "post", "capture", "pin_cycle")

    def __init__(self, pin_cycle=None, **fields):
        for name in self.__slots__[:-1]:
            setattr(self, name, fields.get(name, 0))
        self.pin_cycle = pin_cycle


class Block:
    """Cycle model of opah_readout.

    step(pins) takes the inputs on the pins in a cycle (driven just after the edge that starts
    it) and returns the outputs in that cycle: flop outputs after that edge, or reset values while
    rst_n is low. Then it advances the state over the edge that ends the cycle. After each step,
    `events` says what happened in that cycle (for the cases' bookkeeping and the checks)."""

    def __init__(self, params=None):
        self.params = params or Params()
        self.cycle = -1
        self.serial = 0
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
        self.pre_q = 0
        self.post_q = 0
        self.ring = [None] * p.buf_samples  # the RAM is not reset: None until written
        self.write_ptr = 0          # samples written since reset (the ring address modulo BUF)
        self.history = 0            # consecutive samples written since reset, flush or gap
        self.open = None            # the open event
        self.fifo = deque()         # closed events, oldest first
        self.streamed = deque()     # events whose header was issued, until their last word is taken
        self.current = None         # the event being issued and its next word index
        self.current_next = 0
        self.issued_prev = None     # word issued in the previous clock (data, last)
        self.queue = deque()        # output queue, head on the pins
        self.out_data = 0
        self.out_last = 0
        self.overflow = 0
        self.config_error = 0
        self.trig_orphan = 0
        self.events_stored = 0
        self.events_dropped = 0

    @staticmethod
    def _no_events():
        return {"active": 0, "written": None, "lost": None, "dropped": None, "opened": None,
                "closed": None, "flushed": 0, "flush_sample": None, "captured": None,
                "header": None, "released": None, "taken": None, "discarded": [],
                "orphan": None}

    def peek(self):
        """Outputs of the current cycle if rst_n stays high (none depends on an input pin)."""
        valid = int(bool(self.queue))
        data, last = self.queue[0] if self.queue else (self.out_data, self.out_last)
        return {
            "out_valid": valid,
            "out_data": data,
            "out_last": last,
            "overflow": self.overflow,
            "config_error": self.config_error,
            "trig_orphan": self.trig_orphan,
            "events_stored": self.events_stored,
            "events_dropped": self.events_dropped,
        }

    def oldest_unread_start(self):
        """Start of the oldest unread event: on the stream, else the FIFO head, else open."""
        if self.streamed:
            return self.streamed[0].start
        if self.fifo:
            return self.fifo[0].start
        if self.open is not None:
            return self.open.start
        return None

    def free_space(self):
        start = self.oldest_unread_start()
        if start is None:
            return self.params.buf_samples
        used = self.write_ptr - start
        if not 0 <= used <= self.params.buf_samples:
            raise AssertionError(f"write pointer {self.write_ptr} entered an unread event "
                                 f"starting at {start}")
        return self.params.buf_samples - used

    # --- pins ------------------------------------------------------------------------------

    def _pins(self, pins):
        p = self.params
        unknown = set(pins) - set(INPUT_PINS)
        if unknown:
            raise KeyError(f"unknown pins {sorted(unknown)}")
        full = dict(PIN_DEFAULTS)
        full.update(pins)
        for name in INPUT_PINS:
            value = full[name]
            if name == "in_data":
                if not p.data_min <= value <= (1 << p.data_w) - 1:
                    raise ValueError(f"in_data = {value} does not fit DATA_W")
                full[name] = to_signed(value, p.data_w)
            elif name in ("window_pre", "window_post"):
                if not 0 <= value < (1 << p.setting_w):
                    raise ValueError(f"{name} = {value} does not fit SETTING_W")
            elif value not in (0, 1):
                raise ValueError(f"{name} = {value} is not a bit")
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

    def _counter(self, value, increment, clear):
        if clear:
            return 1 if increment else 0
        return min(value + increment, self.params.count_max)

    def _edge(self, pins):
        p = self.params
        ev = self.events
        s1 = self.s1
        flush_act = s1.flush
        taken = bool(self.queue) and pins["out_ready"]

        # Settings: a capture in s1 judges this clock's sample and loads the working set.
        capture_error = 0
        if s1.capture:
            self.pre_q = min(s1.pre, p.pre_max)
            self.post_q = min(s1.post, p.post_max)
            capture_error = int(s1.pre > p.pre_max or s1.post > p.post_max)
            ev["captured"] = (self.pre_q, self.post_q, capture_error)

        # Write side and window tracker: the sample in s1, judged on the state at the start of
        # this clock.
        free = self.free_space()
        fifo_full = len(self.fifo) >= p.desc_depth
        drop = 0
        close = None
        if flush_act:
            ev["flushed"] = 1
            if s1.valid:
                ev["flush_sample"] = s1.pin_cycle
            if self.open is not None:
                ev["discarded"].append(self.open)
            ev["discarded"].extend(self.fifo)
        elif s1.valid:
            if free == 0:
                ev["lost"] = s1.pin_cycle
                if s1.trig:
                    drop = 1
                next_history = 0
            else:
                index = self.write_ptr
                self.ring[index % p.buf_samples] = s1.data
                ev["written"] = (index, s1.pin_cycle)
                if self.open is not None:
                    event = self.open
                    if s1.trig:
                        event.trig_count = min(event.trig_count + 1, TRIG_COUNT_MAX)
                        limit = event.start + p.max_event - 1
                        wanted = max(event.end, index + self.post_q)
                        if wanted > limit:
                            event.truncated = 1
                        event.end = min(wanted, limit)
                elif s1.trig:
                    if not fifo_full and free >= self.post_q + 1:
                        pre = min(self.pre_q, self.history)
                        self.serial += 1
                        event = Event(start=index - pre, end=index + self.post_q, stamp=s1.stamp,
                                      trig_count=1, truncated=0,
                                      short_history=int(self.history < self.pre_q),
                                      trigger_sample=index, trigger_cycle=s1.pin_cycle,
                                      open_cycle=self.cycle, serial=self.serial)
                        self.open = event
                        ev["opened"] = event
                    else:
                        drop = 1
                if self.open is not None:
                    event = self.open
                    if index == event.end:
                        close = event
                    elif free == 1:
                        # This write fills the ring: the event ends here, cut short.
                        event.end = index
                        event.truncated = 1
                        close = event
                next_history = min(self.history + 1, p.pre_max)
            self.history = next_history
        if drop:
            ev["dropped"] = s1.pin_cycle

        # Sequencer: at most one word a clock, only when the queue cannot overfill.
        occupancy = len(self.queue) + int(self.issued_prev is not None) - int(taken)
        issue = None
        if occupancy <= 1:
            if self.current is None and self.fifo and not flush_act:
                event = self.fifo.popleft()
                event.header_cycle = self.cycle
                self.current = event
                self.current_next = 0
                self.streamed.append(event)
                ev["header"] = event
            if self.current is not None:
                issue = self._word(self.current, self.current_next)
                self.current_next += 1
                if issue[1]:
                    self.current = None

        # Output queue: the head leaves on a handshake, the word issued a clock ago enters.
        if taken:
            word = self.queue.popleft()
            self.out_data, self.out_last = word
            ev["taken"] = word
            if word[1]:
                ev["released"] = self.streamed.popleft()
        if self.issued_prev is not None:
            self.queue.append(self.issued_prev)
        if len(self.queue) > 2:
            raise AssertionError("output queue over two entries")
        self.issued_prev = issue

        # Flush, write pointer, descriptor push.
        if flush_act:
            self.open = None
            self.fifo.clear()
            self.history = 0
        elif s1.valid and ev["written"] is not None:
            self.write_ptr += 1
        if close is not None:
            close.close_cycle = self.cycle
            if len(self.fifo) >= p.desc_depth:
                raise AssertionError("descriptor FIFO overflow")
            self.fifo.append(close)
            self.open = None
            ev["closed"] = close

        # Status, aligned with the sample in s1: what this clock's slot causes wins over the
        # clear that came with it.
        clear = s1.status_clear
        orphan = s1.orphan
        if orphan:
            ev["orphan"] = s1.pin_cycle
        self.overflow = 1 if drop else (0 if clear else self.overflow)
        self.config_error = 1 if capture_error else (0 if clear else self.config_error)
        self.trig_orphan = 1 if orphan else (0 if clear else self.trig_orphan)
        self.events_stored = self._counter(self.events_stored, int(close is not None), clear)
        self.events_dropped = self._counter(self.events_dropped, drop, clear)

        # Input stage, settings registers and time base.
        self.s1 = Slot(self.cycle, valid=pins["in_valid"], trig=pins["in_trig"] & pins["in_valid"],
                       data=pins["in_data"], stamp=self.time_q, flush=pins["flush"],
                       status_clear=pins["status_clear"],
                       orphan=int(bool(pins["in_trig"] and not pins["in_valid"])),
                       pre=pins["window_pre"], post=pins["window_post"],
                       capture=int(bool(self.first_clock or pins["flush"])))
        self.first_clock = 0
        self.time_q = 0 if pins["time_clear"] else to_unsigned(self.time_q + 1, p.time_w)

    def _word(self, event, index):
        """Word `index` of an event's stream, sample words read from the ring now."""
        p = self.params
        total = p.words_per_event(event.length)
        last = int(index == total - 1)
        if index == 0:
            return header_word(event.length, event.truncated, event.short_history,
                               event.trig_count), last
        high, low = stamp_words(p, event.stamp)
        if index == 1:
            return high, last
        if index == 2:
            return low, last
        first = event.start + 2 * (index - HEADER_WORDS)
        pair = [self.ring[first % p.buf_samples]]
        if first + 1 <= event.end:
            pair.append(self.ring[(first + 1) % p.buf_samples])
        if None in pair:
            raise AssertionError(f"read of a ring sample never written since reset ({first})")
        return sample_words(p, pair)[0], last
