"""opah_readout model checks: the cycle model against an independent reading of doc/readout.rst
at sample and event level (windows from the sample stream, the stream as a word schedule), the
accounting of every valid sample and every trigger, and the cases. Exits non-zero on failure."""

import sys

import numpy as np

import opah_readout_model as om

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        if len(FAILURES) <= 20:
            print("FAIL " + message)
    return condition


def full_pins(params, line):
    pins = dict(om.PIN_DEFAULTS)
    pins.update(line)
    pins["in_data"] = om.to_signed(pins["in_data"], params.data_w)
    return pins


# ---------------------------------------------------------------------------------------------
# Independent reading of the specification.
#
# Samples are numbered as written since the last reset; an event is a window [start, end] of
# those numbers. The stream is a list of words, each with the clock it is issued in, the clock it
# is first on the pins and the clock it is taken, from the issue rule: word j is issued in the
# first allowed clock c >= its event's ready clock, after word j-1, with word j-2 taken in or
# before c (the output queue holds two words and a word issued in c is in it at edge c+2).


class GoldenEvent:
    def __init__(self, **fields):
        self.__dict__.update(fields)
        self.words = []
        self.discard_cycle = None
        self.release_cycle = None
        self.header_cycle = None
        self.close_cycle = None

    @property
    def length(self):
        return self.end - self.start + 1

    def unread(self, cycle):
        """Unread at the start of `cycle`: opened at an earlier edge, not discarded or released."""
        return (self.open_cycle < cycle
                and (self.discard_cycle is None or self.discard_cycle >= cycle)
                and (self.release_cycle is None or self.release_cycle > cycle))


class Word:
    __slots__ = ("event", "index", "data", "last", "issue", "head_from", "take")

    def __init__(self, event, index, data, last, issue):
        self.event = event
        self.index = index
        self.data = data
        self.last = last
        self.issue = issue
        self.head_from = None
        self.take = None

    @property
    def on_pins_from(self):
        return max(self.issue + 2, self.head_from)


def active_cycles(lines):
    """Cycles in which the block is out of reset: rst_n high in it and the two cycles before. A
    reset pulse inside a cycle clears the block at once but leaves rst_n high at the edge that
    ends it, which counts as the first of the two edges of the release."""
    active = []
    highs = 0
    seen_reset = False
    for pins in lines:
        if not pins["rst_n"]:
            highs = 1 if pins.get("rst_pulse", 0) else 0
            seen_reset = True
            active.append(False)
        else:
            active.append(seen_reset and highs >= 2)
            highs += 1
    return active


def golden(params, lines):
    """Expected outputs per cycle and the transaction-level record of a pin sequence."""
    lines = [full_pins(params, line) for line in lines]
    if lines and lines[0]["rst_n"]:
        raise ValueError("a pin sequence starts in reset")
    active = active_cycles(lines)
    record = {"events": [], "dropped": [], "drop_reasons": [], "lost": [], "flushed": [],
              "unclocked": [],
              "written": 0, "orphans": 0, "epochs": 0, "read_events": []}
    outputs = []
    epoch = None

    def new_epoch(cycle):
        return {
            "time": 0, "pre": 0, "post": 0, "first_cycle": cycle, "samples": [], "restart": 0,
            "open": None, "events": [], "words": [], "head": 0, "pending": [],
            "out_data": 0, "out_last": 0, "overflow": 0, "config_error": 0, "orphan": 0,
            "stored": 0, "dropped": 0,
        }

    for cycle, pins in enumerate(lines):
        if not pins["rst_n"] or not active[cycle]:
            if not pins["rst_n"] or epoch is None:
                epoch = None
            if pins["in_valid"]:
                record["unclocked"].append(cycle)
            outputs.append({name: 0 for name in om.OUTPUT_PINS})
            continue
        if epoch is None:
            epoch = new_epoch(cycle)
            record["epochs"] += 1
        state = epoch
        words = state["words"]

        # Outputs in this cycle: the state after the edge that started it.
        head = words[state["head"]] if state["head"] < len(words) else None
        on_pins = head is not None and head.on_pins_from <= cycle
        outputs.append({
            "out_valid": int(on_pins),
            "out_data": head.data if on_pins else state["out_data"],
            "out_last": head.last if on_pins else state["out_last"],
            "overflow": state["overflow"],
            "config_error": state["config_error"],
            "trig_orphan": state["orphan"],
            "events_stored": state["stored"],
            "events_dropped": state["dropped"],
        })

        # Slot s1: the pins of the previous cycle if that edge was a clock of this epoch.
        previous = lines[cycle - 1] if cycle > 0 and active[cycle - 1] else None
        flush_act = bool(previous and previous["flush"])
        valid = bool(previous and previous["in_valid"])
        # Settings captured from the pins of the epoch's first cycle and of a flush cycle, in
        # force for the sample that came with them.
        capture_error = 0
        if previous and (cycle - 1 == state["first_cycle"] or previous["flush"]):
            state["pre"] = min(previous["window_pre"], params.pre_max)
            state["post"] = min(previous["window_post"], params.post_max)
            capture_error = int(previous["window_pre"] > params.pre_max
                                or previous["window_post"] > params.post_max)

        # The handshake of this cycle.
        taken = None
        if on_pins and pins["out_ready"]:
            taken = head
            head.take = cycle
            state["out_data"], state["out_last"] = head.data, head.last
            state["head"] += 1
            if state["head"] < len(words):
                words[state["head"]].head_from = cycle + 1
            if head.last:
                head.event.release_cycle = cycle + 1

        # Write side.
        unread = [event for event in state["events"] if event.unread(cycle)]
        written = len(state["samples"])
        free = params.buf_samples
        if unread:
            free = params.buf_samples - (written - min(event.start for event in unread))
        fifo_count = sum(1 for event in state["events"]
                         if event.close_cycle is not None and event.close_cycle < cycle
                         and (event.discard_cycle is None or event.discard_cycle >= cycle)
                         and (event.header_cycle is None or event.header_cycle >= cycle))
        drop = False
        closed = False
        if flush_act:
            if valid:
                record["flushed"].append(cycle - 1)
        elif valid:
            trig = previous["in_trig"]
            if free == 0:
                record["lost"].append(cycle - 1)
                state["restart"] = written          # the gap: history restarts after it
                drop = bool(trig)
                reason = "lost"
            else:
                number = written
                state["samples"].append((previous["in_data"], cycle - 1, previous["in_trig"]))
                record["written"] += 1
                history = number - state["restart"]
                event = state["open"]
                if event is not None:
                    if trig:
                        event.triggers.append(number)
                        event.end = max(event.end, number + state["post"])
                elif trig:
                    if fifo_count < params.desc_depth and free >= state["post"] + 1:
                        start = number - min(state["pre"], history)
                        event = GoldenEvent(start=start, end=number + state["post"],
                                            triggers=[number], trigger_cycle=cycle - 1,
                                            stamp=previous["stamp"],
                                            short=int(history < state["pre"]),
                                            open_cycle=cycle, cut_by_ring=False,
                                            history=history,
                                            post=state["post"], pre=state["pre"],
                                            empty_at_open=not unread
                                            and state["head"] == len(words))
                        state["open"] = event
                        state["events"].append(event)
                    else:
                        drop = True
                        reason = "fifo" if fifo_count >= params.desc_depth else "space"
                event = state["open"]
                if event is not None:
                    limit = event.start + params.max_event - 1
                    if number == min(event.end, limit):
                        closed = True
                    elif free == 1:
                        event.cut_by_ring = True
                        event.end = number
                        closed = True
                    if closed:
                        event.close_cycle = cycle
                        event.truncated = int(event.cut_by_ring or event.end > limit)
                        event.end = min(event.end, limit)
                        event.trig_count = min(len(event.triggers), om.TRIG_COUNT_MAX)
                        event.samples = [state["samples"][index][0]
                                         for index in range(event.start, event.end + 1)]
                        state["pending"].append(event)
                        state["open"] = None
            if drop:
                record["dropped"].append(cycle - 1)
                record["drop_reasons"].append((reason, free, fifo_count))

        # Stream: the next word, if the issue rule allows one in this clock.
        count = len(words)
        allowed = count < 2 or (words[count - 2].take is not None
                                and words[count - 2].take <= cycle)
        if allowed:
            word_event = None
            index = 0
            if words and not words[-1].last:
                word_event = words[-1].event
                index = words[-1].index + 1
            elif not flush_act:
                ready = [event for event in state["pending"] if event.close_cycle < cycle]
                if ready:
                    word_event = ready[0]
                    state["pending"].remove(word_event)
                    word_event.header_cycle = cycle
            if word_event is not None:
                if index == 0:
                    word_event.stream = om.event_words(
                        params, word_event.length, word_event.truncated, word_event.short,
                        word_event.trig_count, word_event.stamp, word_event.samples)
                data, last = word_event.stream[index]
                word = Word(word_event, index, data, last, cycle)
                if count == state["head"]:
                    word.head_from = cycle
                words.append(word)
                word_event.words.append(word)

        # Flush: the open event and every event not yet on the stream are discarded.
        if flush_act:
            for event in state["events"]:
                if event.header_cycle is None and event.discard_cycle is None:
                    event.discard_cycle = cycle
            state["pending"] = []
            state["open"] = None
            state["restart"] = len(state["samples"])

        # Status: the clear of the s1 cycle clears what earlier pins caused; what the pins of
        # that cycle cause (drop, close, orphan, clamp) is kept.
        clear = bool(previous and previous["status_clear"])
        orphan = int(bool(previous and previous["in_trig"] and not previous["in_valid"]))
        record["orphans"] += orphan
        for name, value in (("overflow", int(drop)), ("config_error", capture_error),
                            ("orphan", orphan)):
            state[name] = 1 if value else (0 if clear else state[name])
        for name, value in (("stored", int(closed)), ("dropped", int(drop))):
            state[name] = value if clear else min(state[name] + value, params.count_max)

        # The stamp of this cycle's sample and the time base's next value.
        pins["stamp"] = state["time"]
        state["time"] = 0 if pins["time_clear"] else (state["time"] + 1) % (1 << params.time_w)

        if cycle + 1 == len(lines) or not lines[cycle + 1]["rst_n"]:
            record["events"].extend(state["events"])

    # Valid samples registered but never judged: the reset came first, or the pins ended.
    record["cut"] = [cycle for cycle, pins in enumerate(lines)
                     if pins["in_valid"] and active[cycle]
                     and (cycle + 1 == len(lines) or not active[cycle + 1])]
    record["read_events"] = [event for event in record["events"]
                             if event.words and event.words[-1].last
                             and event.words[-1].take is not None]
    return outputs, record


# ---------------------------------------------------------------------------------------------
# The cycle model against the reading above, and the transaction-level checks.


def run_block(params, lines):
    block = om.Block(params)
    outs = []
    events = []
    for line in lines:
        outs.append(block.step(line))
        events.append(block.events)
    return outs, events


def stream_by_epoch(params, lines, outs):
    """Accepted words per reset epoch, from the pins."""
    epochs = []
    current = None
    for pins, out in zip(lines, outs):
        if not pins.get("rst_n", 1):
            current = None
            continue
        if current is None:
            current = []
            epochs.append(current)
        if out["out_valid"] and pins.get("out_ready", 0):
            current.append((out["out_data"], out["out_last"]))
    return epochs


def compare(params, lines, label, played=None):
    """Cycle model vs golden on every output every cycle, the stream against the windows, and
    the accounting. `played` is (outputs, events) of a run already made, else the model runs
    here. Returns (cycle model outputs, per-cycle model events, golden record)."""
    outs, events = played if played is not None else run_block(params, lines)
    want, record = golden(params, lines)
    mismatches = 0
    for cycle, (have, expect) in enumerate(zip(outs, want, strict=True)):
        if have != expect:
            mismatches += 1
            if mismatches <= 3:
                diff = {name: (have[name], expect[name])
                        for name in om.OUTPUT_PINS if have[name] != expect[name]}
                check(False, f"{label} {params} cycle {cycle}: model vs spec reading {diff}")
    check_transactions(params, lines, outs, events, record, label)
    return outs, events, record


def check_transactions(params, lines, outs, events, record, label):
    full = [full_pins(params, line) for line in lines]
    # Every event read is exactly its window's samples from the pins, with its header and stamp.
    decoded = []
    for epoch in stream_by_epoch(params, full, outs):
        got, leftover = om.decode_stream(params, epoch)
        decoded.extend(got)
        del leftover  # a reset may cut the last event of an epoch
    read = record["read_events"]
    check(len(decoded) == len(read),
          f"{label}: {len(decoded)} events decoded from the stream, {len(read)} read")
    for number, (got, event) in enumerate(zip(decoded, read)):
        want = {"length": event.length, "truncated": event.truncated, "short": event.short,
                "trig_count": event.trig_count, "stamp": event.stamp,
                "samples": event.samples}
        have = {name: got[name] for name in want}
        if not check(have == want and not got["problems"],
                     f"{label}: event {number} {have} {got['problems']}, expected {want}"):
            break
    # Window rules at sample level, from the triggers as they came.
    for event in record["events"]:
        if event.close_cycle is None:
            continue
        first = event.triggers[0]
        check(event.start <= first <= event.end and event.length <= params.max_event,
              f"{label}: window [{event.start}, {event.end}] trigger {first}")
        check(event.start == first - min(event.pre, event.history)
              and event.short == int(event.history < event.pre),
              f"{label}: pre part of the window at {event.start}")
        ideal_end = max(trigger + event.post for trigger in event.triggers
                        if trigger <= event.end)
        check(event.end == ideal_end or event.truncated,
              f"{label}: window end {event.end}, expected {ideal_end}")
        check(event.words == [] or len(event.words) <= params.words_per_event(event.length),
              f"{label}: more words than the header announces")
    # Accounting: every valid sample on the pins in exactly one class.
    valid_cycles = [cycle for cycle, pins in enumerate(full) if pins["in_valid"]]
    written = sum(1 for event in events if event["written"] is not None)
    lost = [event["lost"] for event in events if event["lost"] is not None]
    flushed = [event["flush_sample"] for event in events if event["flush_sample"] is not None]
    dropped = [event["dropped"] for event in events if event["dropped"] is not None]
    in_flight = len(record["cut"])
    classes = written + len(lost) + len(flushed) + len(record["unclocked"]) + in_flight
    check(classes == len(valid_cycles),
          f"{label}: {len(valid_cycles)} valid samples, accounted {classes} "
          f"(written {written}, lost {len(lost)}, flushed {len(flushed)}, "
          f"in reset {len(record['unclocked'])}, cut by reset {in_flight})")
    check(written == record["written"] and lost == record["lost"]
          and flushed == record["flushed"] and dropped == record["dropped"],
          f"{label}: model events differ from the spec reading (written {written} vs "
          f"{record['written']}, lost {len(lost)} vs {len(record['lost'])}, dropped "
          f"{len(dropped)} vs {len(record['dropped'])})")
    # Every trigger on a registered sample: accepted, retrigger, dropped, flushed or cut.
    unclocked = set(record["unclocked"])
    triggers = sum(1 for cycle in valid_cycles if full[cycle]["in_trig"]
                   and cycle not in unclocked)
    in_events = sum(len(event.triggers) for event in record["events"])
    flushed_trig = sum(1 for cycle in record["flushed"] if full[cycle]["in_trig"])
    cut_trig = sum(1 for cycle in record["cut"] if full[cycle]["in_trig"])
    check(triggers == in_events + len(record["dropped"]) + flushed_trig + cut_trig,
          f"{label}: {triggers} triggers, {in_events} in events, {len(record['dropped'])} "
          f"dropped, {flushed_trig} flushed, {cut_trig} cut by reset")
    stored = [event["closed"].close_cycle - 1 for event in events if event["closed"] is not None]
    check(stored == [event.close_cycle - 1 for event in record["events"]
                     if event.close_cycle is not None],
          f"{label}: {len(stored)} events stored by the model")
    # The counters on the pins against a plain count of what landed since the last clear.
    active = active_cycles(full)
    for name, causes in (("events_dropped", record["dropped"]), ("events_stored", stored)):
        check_counter(params, full, outs, active, name, causes, label)


def check_counter(params, full, outs, active, name, causes, label):
    """A cause with pins in cycle p is counted from cycle p + 2; a status_clear with pins in
    cycle q leaves only the causes of cycles >= q, from cycle q + 2."""
    causes = sorted(causes)
    floor = None
    pending_clear = []
    index = 0
    for cycle, pins in enumerate(full):
        if not active[cycle]:
            floor = None
            check(outs[cycle][name] == 0, f"{label}: {name} not 0 in reset, cycle {cycle}")
            continue
        if floor is None:
            floor = cycle
            pending_clear = []
        while pending_clear and pending_clear[0] + 2 <= cycle:
            floor = pending_clear.pop(0)
        while index < len(causes) and causes[index] + 2 <= cycle:
            index += 1
        count = sum(1 for cause in causes[:index] if cause >= floor)
        if not check(outs[cycle][name] == min(count, params.count_max),
                     f"{label}: {name} {outs[cycle][name]} in cycle {cycle}, counted {count}"):
            return
        if pins["status_clear"]:
            pending_clear.append(cycle)


# ---------------------------------------------------------------------------------------------
# Stimulus for random sessions.


class Stimulus:
    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.lines = []
        self.static = {"window_pre": 0, "window_post": 0}
        self.valid_rate = 0.9
        self.trig_rate = 0.02
        self.ready_rate = 0.8

    def cycle(self, **pins):
        rng = self.rng
        line = dict(self.static)
        line["in_valid"] = int(rng.random() < self.valid_rate)
        line["in_data"] = int(rng.integers(self.params.data_min, self.params.data_max + 1))
        line["in_trig"] = int(rng.random() < self.trig_rate)
        line["out_ready"] = int(rng.random() < self.ready_rate)
        line.update(pins)
        self.lines.append(line)

    def reset(self, cycles):
        for _ in range(cycles):
            self.cycle(rst_n=0)


def random_session(params, rng, cycles):
    stim = Stimulus(params, rng)
    limit = 1 << params.setting_w
    stim.static = {"window_pre": int(rng.integers(0, params.pre_max + 1)),
                   "window_post": int(rng.integers(0, params.post_max + 1))}
    stim.reset(3)
    while len(stim.lines) < cycles:
        choice = rng.random()
        if choice < 0.1:
            stim.valid_rate = float(rng.choice([0.3, 0.8, 1.0]))
        elif choice < 0.2:
            stim.trig_rate = float(rng.choice([0.0, 0.005, 0.03, 0.2, 0.8]))
        elif choice < 0.3:
            stim.ready_rate = float(rng.choice([0.0, 0.1, 0.5, 0.9, 1.0]))
        elif choice < 0.36:
            stim.cycle(flush=1)
        elif choice < 0.38:
            stim.reset(int(rng.integers(1, 4)))
        elif choice < 0.42:
            stim.cycle(status_clear=1)
        elif choice < 0.45:
            stim.cycle(time_clear=1)
        elif choice < 0.5:
            stim.static = {"window_pre": int(rng.integers(0, limit)),
                           "window_post": int(rng.integers(0, limit))}
        else:
            for _ in range(int(rng.integers(1, 120))):
                stim.cycle()
    return stim.lines


# ---------------------------------------------------------------------------------------------
# Directed checks.


def check_words(params):
    check(om.header_word(5, 1, 0, 300) == 0xA0000000 | (1 << 27) | (255 << 18) | 5,
          "header word fields")
    words = om.sample_words(params, [params.data_min, -1, params.data_max])
    expect_low = om.to_unsigned(params.data_min, 16)
    check(words == [(0xFFFF << 16) | expect_low, params.data_max],
          f"sample words {words} at DATA_W {params.data_w}")
    stream = om.event_words(params, 3, 0, 1, 2, (1 << 40) | 7, [1, 2, 3])
    events, leftover = om.decode_stream(params, stream)
    check(len(events) == 1 and not leftover and events[0]["samples"] == [1, 2, 3]
          and events[0]["stamp"] == (1 << 40) | 7 and not events[0]["problems"],
          f"decode of one event {events}")


def lone_trigger_lines(params, pre, post, lead, ready=1, gap_after=600):
    lines = [{"rst_n": 0}] * 3
    for index in range(lead + post + gap_after):
        lines.append({"in_valid": 1, "in_data": (index % 50) - 20, "in_trig": int(index == lead),
                      "window_pre": pre, "window_post": post, "out_ready": ready})
    return lines


def check_latency(params):
    """Trigger sample on the pins in cycle t: header on the pins in t + POST + 4."""
    for pre, post in ((0, 0), (params.pre_max, 1), (3, params.post_max)):
        lead = pre + 10
        lines = lone_trigger_lines(params, pre, post, lead)
        outs, _, record = compare(params, lines, f"latency pre {pre} post {post}")
        trigger_cycle = 3 + lead
        first = next(cycle for cycle, out in enumerate(outs) if out["out_valid"])
        check(first - trigger_cycle == post + params.latency_offset,
              f"latency {first - trigger_cycle} for POST {post}")
        check(len(record["read_events"]) == 1 and record["read_events"][0].length == pre + 1 + post
              and not record["read_events"][0].short, f"lone window pre {pre} post {post}")


def check_release(params):
    """Settings captured in the first clock after release; stamps count from it."""
    lines = [{"rst_n": 0}] * 2
    for index in range(60):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": int(index == 2),
                      "window_pre": 2, "window_post": 3, "out_ready": 1})
    outs, _, record = compare(params, lines, "release")
    check(all(all(value == 0 for value in out.values()) for out in outs[:4]), "reset outputs")
    event = record["read_events"][0]
    check(event.samples == [2, 3, 4, 5] and event.short and event.stamp == 0,
          f"first sample after release: {event.samples} stamp {event.stamp}")


def check_clamp(params):
    limit = (1 << params.setting_w) - 1
    lines = lone_trigger_lines(params, limit, limit, params.pre_max + 5)
    outs, _, record = compare(params, lines, "clamp")
    event = record["read_events"][0]
    flags = [out["config_error"] for out in outs[5:8]]
    check(event.length == params.pre_max + 1 + params.post_max and flags == [0, 0, 1],
          f"clamped window {event.length}, config_error in cycles 5..7 {flags}")


def check_reset_table(params):
    """The specification's reset table: rst_n high from cycle r-1 (edges r and r+1), the pins of
    cycle r+1 registered first and captured; a trigger on that sample with POST 0 gives the
    earliest header, in cycle r+5; a clamp is visible in r+3; T(r+1) = 0."""
    over = (1 << params.setting_w) - 1
    lines = [{"rst_n": 0}] * 3
    for index in range(30):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": 1, "window_pre": over,
                      "window_post": 0, "out_ready": 1, "time_clear": int(index == 0)})
    outs, _, record = compare(params, lines, "reset table")
    first = 3 + 2        # cycle r+1
    header = next(cycle for cycle, out in enumerate(outs) if out["out_valid"])
    errors = [out["config_error"] for out in outs]
    check(header == first + 4 and errors.index(1) == first + 2
          and all(not any(out.values()) for out in outs[:first + 1]),
          f"reset table: header in {header}, config_error from {errors.index(1)}, r+1 = {first}")
    event = record["read_events"][0]
    check(event.samples == [2] and event.stamp == 0 and event.short,
          f"reset table: first event {event.samples}, stamp {event.stamp}")


def check_reset_pulse_table(params):
    """The reset table for a pulse of rst_n inside cycle k, high at every edge: everything is
    cleared at once, so every output is 0 from cycle k (a header held on the stream too); the
    synchronizer's release is the two edges after rst_n rose, k+1 and k+2 (r = k+1), so the pins
    of cycle k+2 are the first registered and captured: a trigger on that sample with POST 0 gives
    its header in k+6, a clamp is visible in k+4, T(k+2) = 0."""
    over = (1 << params.setting_w) - 1
    lines = [{"rst_n": 0}] * 3
    for index in range(12):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": int(index == 5),
                      "window_pre": 1, "window_post": 1, "out_ready": 0})
    pulse = len(lines)
    lines.append({"rst_n": 0, "rst_pulse": 1, "in_valid": 1, "in_trig": 1})
    for index in range(30):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": 1, "window_pre": over,
                      "window_post": 0, "out_ready": 1})
    outs, _, record = compare(params, lines, "reset pulse table")
    check(outs[pulse - 1]["out_valid"] == 1,
          "reset pulse table: no word waiting on the stream before the pulse")
    header = next(cycle for cycle in range(pulse, len(outs)) if outs[cycle]["out_valid"])
    errors = [out["config_error"] for out in outs[pulse:]]
    check(header == pulse + 6 and errors.index(1) == 4
          and all(not any(out.values()) for out in outs[pulse:pulse + 3]),
          f"reset pulse table: pulse in {pulse}, header in {header}, config_error from "
          f"{pulse + errors.index(1)}")
    event = record["read_events"][0]
    check(len(record["read_events"]) > 1 and event.samples == [1] and event.stamp == 0
          and event.short,
          f"reset pulse table: first event {event.samples}, stamp {event.stamp}")


def check_retrigger_table(params):
    """The specification's retrigger table: PRE 2, POST 3, triggers on samples 10 and 12."""
    lines = [{"rst_n": 0}] * 3 + [{}] * 2
    base = len(lines)
    for index in range(10 + 17):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": int(index in (10, 12)),
                      "window_pre": 2, "window_post": 3, "out_ready": 1})
    outs, _, record = compare(params, lines, "retrigger table")
    zero = base + 10
    stamp = 10
    header = om.header_word(8, 0, 0, 2)
    words = [header, 0, stamp] + [((2 * k + 9) << 16) | (2 * k + 8) for k in range(4)]
    want_valid = [0] * 9 + [1] * 7 + [0]
    want_data = [None] * 9 + words + [words[-1]]
    want_last = [0] * 15 + [1, 1]
    for offset in range(17):
        out = outs[zero + offset]
        check(out["out_valid"] == want_valid[offset] and out["out_last"] == want_last[offset]
              and (want_data[offset] is None or out["out_data"] == want_data[offset]),
              f"retrigger table cycle {offset}: {out}")
    event = record["read_events"][0]
    check(event.start == 8 and event.end == 15 and event.trig_count == 2,
          f"retrigger table window {event}")


def check_issue_table(params):
    """The specification's issue table: L = 3, S even, out_ready 0 0 0 0 1 0 1 1 1 1 1 from the
    first cycle the descriptor is the FIFO head."""
    ready = [0, 0, 0, 0, 1, 0, 1, 1, 1, 1, 1]
    block = om.Block(params)
    for _ in range(3):
        block.step({"rst_n": 0})
    cycle = None
    rows = []
    # The first clock out of reset is the third with rst_n high: its sample is number 0, so the
    # trigger on step 12 is on sample 10, even.
    for step in range(80):
        if cycle is None and block.fifo:
            cycle = 0
        pins = {"in_valid": 1, "in_data": step, "in_trig": int(step == 12), "window_pre": 0,
                "window_post": 2, "out_ready": 0}
        if cycle is not None:
            pins["out_ready"] = ready[cycle]
            pins["in_valid"] = 0
        out = block.step(pins)
        if cycle is not None:
            rows.append((out, block.events))
            cycle += 1
            if cycle == len(ready):
                break
    released = [offset for offset, (_, events) in enumerate(rows) if events["released"]]
    check(released == [9], f"issue table: last word taken in cycle {released}, expected 9")
    event = rows[9][1]["released"]
    check(event.start == 10 and event.length == 3, f"issue table: event {event}")
    names = {"H": om.header_word(3, 0, 0, 1), "T1": event.stamp >> 32,
             "T0": event.stamp & 0xFFFFFFFF, "D0": (13 << 16) | 12, "D1": 14}
    want = "- - H H H T1 T1 T0 D0 D1 D1".split()
    lasts = [0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1]
    valids = [0, 0, 1, 1, 1, 1, 1, 1, 1, 1, 0]
    for offset, (out, _) in enumerate(rows):
        expect = names.get(want[offset])
        check(out["out_valid"] == valids[offset] and out["out_last"] == lasts[offset]
              and (expect is None or out["out_data"] == expect),
              f"issue table cycle {offset}: {out}")


def check_flush_table(params):
    """Flush in cycle t: sample b of cycle t discarded, settings of cycle t captured (clamp
    visible t+2), the sample of t+1 starts the new history."""
    lines = [{"rst_n": 0}] * 3 + [{}] * 2
    for index in range(40):
        lines.append({"in_valid": 1, "in_data": index, "in_trig": 0, "window_pre": 3,
                      "window_post": 2, "out_ready": 1})
    flush_cycle = len(lines)
    over = (1 << params.setting_w) - 1
    lines.append({"in_valid": 1, "in_data": 100, "in_trig": 1, "flush": 1, "window_pre": over,
                  "window_post": 1, "out_ready": 1})
    lines.append({"in_valid": 1, "in_data": 101, "in_trig": 1, "window_pre": 0,
                  "window_post": 0, "out_ready": 1})
    for index in range(30):
        lines.append({"in_valid": 1, "in_data": 102 + index, "window_pre": 0, "window_post": 0,
                      "out_ready": 1})
    outs, _, record = compare(params, lines, "flush table")
    flags = [outs[flush_cycle + offset]["config_error"] for offset in range(3)]
    check(flags == [0, 0, 1], f"flush table: config_error {flags}")
    event = record["read_events"][0]
    check(event.samples == [101, 102] and event.short and record["flushed"] == [flush_cycle],
          f"flush table: event {event.samples} short {event.short}")
    header = next(cycle for cycle, out in enumerate(outs) if out["out_valid"])
    check(header == flush_cycle + 1 + 1 + 4, f"flush table: header in cycle {header}")


def main():
    for params in (om.DEFAULT, om.REDUCED):
        check_words(params)
        check_release(params)
        check_latency(params)
        check_clamp(params)
        check_reset_table(params)
        check_reset_pulse_table(params)
        check_retrigger_table(params)
        check_issue_table(params)
        check_flush_table(params)
        rng = np.random.default_rng(4242 if params is om.DEFAULT else 4243)
        sessions = 6
        for session in range(sessions):
            lines = random_session(params, rng, 3000)
            compare(params, lines, f"random session {session}")
    if FAILURES:
        print(f"check_model: {len(FAILURES)} failures")
        return 1
    print("PASS readout-model: cycle model equals the spec reading on every output every cycle")
    return 0


if __name__ == "__main__":
    sys.exit(main())
