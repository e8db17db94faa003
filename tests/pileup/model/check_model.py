"""opah_pileup model checks: the cycle model against an independent reading of doc/pileup.rst at
the level of the trigger list (for each trigger its history, the neighbours in its windows, its
dead clock, its fate, decision cycle and stamp; the counters as counts since the last clear; the
sticky flag from its sets and clears), the accounting, the specification's examples and cycle
tables, and random sessions at both parameter sets. Exits non-zero on failure."""

import bisect
import sys

import numpy as np

import opah_pileup_model as om

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        if len(FAILURES) <= 20:
            print("FAIL " + message)
    return condition


def full_pins(line):
    pins = dict(om.PIN_DEFAULTS)
    pins.update(line)
    return pins


# ---------------------------------------------------------------------------------------------
# Independent reading of the specification.
#
# The pins are cut into epochs (clocks out of reset, whose pins the block registers) and each
# epoch into segments at its restarts (the first clock and every flush clock), each with the set
# captured from the pins of its first clock. The history of a trigger is the triggers of its
# segment, the flush clock's own excluded. Its windows are searched in that list; its dead clock
# follows from the last veto clock before it and the hold-off in force at that veto; its fate is
# decided by the next flush and the end of the epoch; what the pins show follows by the fixed
# latencies of the specification's pipeline table.

DECISION_LAT = 4        # the specification's L
TIME_COUNT_LAT = 3      # pins clock t counted in real_time and live_time, visible in t+3
CLEAR_LAT = 3           # counters_clear of pins clock k: counts visible from k+3 only
CONFIG_LAT = 2          # a clamp or a status_clear of pins clock t, visible in t+2


def active_cycles(lines):
    """Cycles whose pins the block registers: rst_n high in it and the two cycles before. A reset
    pulse inside a cycle leaves rst_n high at the edge that ends it, the synchronizer's first."""
    active = []
    highs = 0
    seen_reset = False
    for pins in lines:
        if not pins["rst_n"]:
            highs = 1 if pins.get(om.RESET_PULSE, 0) else 0
            seen_reset = True
            active.append(False)
        else:
            active.append(seen_reset and highs >= 2)
            highs += 1
    return active


def epochs_of(lines, active):
    """Runs of active cycles as (first, last, ended by a reset)."""
    runs = []
    start = None
    for cycle, flag in enumerate(active):
        if flag and start is None:
            start = cycle
        if not flag and start is not None:
            runs.append((start, cycle - 1, True))
            start = None
    if start is not None:
        runs.append((start, len(active) - 1, False))
    return runs


def settings_of(params, pins):
    """The captured set from the pins of one clock: {PRE, POST, HOLDOFF, clamped}."""
    pre, post, holdoff = pins["pre_window"], pins["post_window"], pins["veto_holdoff"]
    clamped = int(pre > params.window_max or post > params.window_max
                  or holdoff > params.holdoff_max)
    return {"PRE": min(pre, params.window_max), "POST": min(post, params.window_max),
            "HOLDOFF": min(holdoff, params.holdoff_max), "clamped": clamped}


def sticky_at(cycle, sets, clears):
    """A sticky flag in `cycle`: set at the visible cycles `sets`, cleared at `clears`, a set in
    the clearing cycle wins."""
    last_set = max((time for time in sets if time <= cycle), default=None)
    last_clear = max((time for time in clears if time <= cycle), default=None)
    return int(last_set is not None and (last_clear is None or last_set >= last_clear))


def golden(params, lines):
    """Expected outputs per cycle and the trigger-level record of a pin sequence."""
    p = params
    lines = [full_pins(line) for line in lines]
    if lines and lines[0]["rst_n"]:
        raise ValueError("a pin sequence starts in reset")
    active = active_cycles(lines)
    zero = {name: 0 for name in om.OUTPUT_PINS}
    outputs = [dict(zero) for _ in lines]
    record = {"epochs": 0, "triggers": [], "segments": [], "dead": {}, "real_clocks": 0,
              "live_clocks": 0, "unregistered_triggers": 0}
    record["unregistered_triggers"] = sum(1 for cycle, pins in enumerate(lines)
                                          if pins["in_trig"] and not active[cycle])
    for first, last, by_reset in epochs_of(lines, active):
        record["epochs"] += 1
        # Time base: T(first) = 0.
        stamps = {}
        time = 0
        for cycle in range(first, last + 1):
            stamps[cycle] = time
            time = 0 if lines[cycle]["time_clear"] else (time + 1) % p.time_mod
        # Segments at the restarts.
        segments = []
        segment_of = {}
        for cycle in range(first, last + 1):
            if cycle == first or lines[cycle]["flush"]:
                segments.append({"start": cycle, "set": settings_of(p, lines[cycle]),
                                 "history": []})
            segment_of[cycle] = len(segments) - 1
        for cycle in range(first, last + 1):
            if lines[cycle]["in_trig"] and not lines[cycle]["flush"]:
                segments[segment_of[cycle]]["history"].append(cycle)
        record["segments"].extend(segments)
        # Dead clocks: the last veto clock s before t and the hold-off in force at s.
        dead = {}
        last_veto = None
        for cycle in range(first, last + 1):
            if lines[cycle]["veto"]:
                dead[cycle] = "veto"
                last_veto = cycle
            elif last_veto is not None and \
                    cycle - last_veto <= segments[segment_of[last_veto]]["set"]["HOLDOFF"]:
                dead[cycle] = "holdoff"
            else:
                dead[cycle] = None
        record["dead"].update(dead)
        # Every trigger on a registered clock and what becomes of it.
        decisions = {}
        for cycle in range(first, last + 1):
            if not lines[cycle]["in_trig"]:
                continue
            index = segment_of[cycle]
            segment = segments[index]
            pre_w, post_w = segment["set"]["PRE"], segment["set"]["POST"]
            history = segment["history"]
            trigger = {"pin_cycle": cycle, "PRE": pre_w, "POST": post_w,
                       "stamp": stamps[cycle], "dead": dead[cycle], "pre_neighbours": [],
                       "post_neighbours": [], "fate": None, "decision_cycle": None,
                       "pileup": 0, "vetoed": 0, "accepted": 0}
            next_flush = segments[index + 1]["start"] if index + 1 < len(segments) else None
            if lines[cycle]["flush"]:
                trigger["fate"] = "F"       # the flush clock's own trigger
            else:
                low = bisect.bisect_left(history, cycle - pre_w)
                high = bisect.bisect_right(history, cycle + post_w)
                trigger["pre_neighbours"] = [t for t in history[low:high] if t < cycle]
                trigger["post_neighbours"] = [t for t in history[low:high] if t > cycle]
                if next_flush is not None and cycle + post_w >= next_flush:
                    trigger["fate"] = "F"
                elif cycle + post_w + DECISION_LAT > last:
                    trigger["fate"] = "R" if by_reset else "P"
                else:
                    trigger["fate"] = "D"
            if trigger["fate"] == "D":
                trigger["decision_cycle"] = cycle + post_w + DECISION_LAT
                trigger["vetoed"] = int(dead[cycle] is not None)
                neighbours = trigger["pre_neighbours"] or trigger["post_neighbours"]
                trigger["pileup"] = int(not trigger["vetoed"] and bool(neighbours))
                trigger["accepted"] = int(not trigger["vetoed"] and not trigger["pileup"])
                decisions[trigger["decision_cycle"]] = trigger
            record["triggers"].append(trigger)
        # Counters: counts since the last clear, saturating; config_error from its sets.
        clears = [cycle + CLEAR_LAT for cycle in range(first, last + 1)
                  if lines[cycle]["counters_clear"]]
        config_sets = [segment["start"] + CONFIG_LAT for segment in segments
                       if segment["set"]["clamped"]]
        config_clears = [cycle + CONFIG_LAT for cycle in range(first, last + 1)
                         if lines[cycle]["status_clear"]]
        counts = {name: 0 for name in om.COUNTERS}
        clear_set = set(clears)
        held = (0, 0, 0)
        for cycle in range(first, last + 1):
            if cycle in clear_set:
                counts = {name: 0 for name in om.COUNTERS}
            counted = cycle - TIME_COUNT_LAT
            if counted >= first:
                counts["real_time"] += 1
                counts["live_time"] += int(dead[counted] is None)
            out = outputs[cycle]
            trigger = decisions.get(cycle)
            if trigger is not None:
                counts["trig_count"] += 1
                counts["accepted_count"] += trigger["accepted"]
                counts["pileup_count"] += trigger["pileup"]
                counts["vetoed_count"] += trigger["vetoed"]
                held = (trigger["pileup"], trigger["vetoed"], trigger["stamp"])
                out["decision_valid"] = 1
            out["decision_pileup"], out["decision_vetoed"], out["decision_stamp"] = held
            for name in om.COUNTERS:
                out[name] = min(counts[name], p.count_max)
            out["config_error"] = sticky_at(cycle, config_sets, config_clears)
        record["real_clocks"] += last - first + 1
        record["live_clocks"] += sum(1 for cycle in range(first, last + 1)
                                     if dead[cycle] is None)
    return outputs, record


# ---------------------------------------------------------------------------------------------
# The cycle model against the reading above, and the accounting.


def run_block(params, lines):
    block = om.Block(params)
    outs = []
    events = []
    for line in lines:
        outs.append(block.step(line))
        events.append(block.events)
    return outs, events


def compare(params, lines, label, played=None):
    """Cycle model vs the reading on every output every cycle, and the accounting. `played` is
    (outputs, events) of a run already made, else the model runs here. Returns (cycle model
    outputs, per-cycle model events, record)."""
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
    p = params
    full = [full_pins(line) for line in lines]
    triggers = record["triggers"]
    decided = [trigger for trigger in triggers if trigger["fate"] == "D"]
    # The model's decisions, with the flags it worked out, against the reading's neighbours.
    # A decision made at the edge ending the last clock before a reset (or the last line) never
    # reaches the pins.
    model = [(cycle + 1, event["decided"]) for cycle, event in enumerate(events)
             if event["decided"] is not None and cycle + 1 < len(full)
             and full[cycle + 1]["rst_n"]]
    same = len(model) == len(decided)
    for (cycle, have), want in zip(model, decided):
        same &= (have["pin_cycle"] == want["pin_cycle"] and cycle == want["decision_cycle"]
                 and have["stamp"] == want["stamp"]
                 and bool(have["pre"]) == bool(want["pre_neighbours"])
                 and bool(have["post"]) == bool(want["post_neighbours"])
                 and bool(have["dead"]) == (want["dead"] is not None))
    check(same, f"{label}: the model's {len(model)} decisions differ from the reading's "
          f"{len(decided)}")
    # Exactly one decision per decided trigger, in trigger order, POST + 4 after it.
    valid_cycles = [cycle for cycle, out in enumerate(outs) if out["decision_valid"]]
    check(valid_cycles == [trigger["decision_cycle"] for trigger in decided],
          f"{label}: decision_valid cycles differ from the decided triggers")
    check(all(trigger["decision_cycle"] - trigger["pin_cycle"] == trigger["POST"] + DECISION_LAT
              for trigger in decided), f"{label}: a decision off POST + 4")
    check(all(left["pin_cycle"] < right["pin_cycle"] for left, right in zip(decided, decided[1:])),
          f"{label}: decisions out of order")
    # Every trigger on a registered clock in exactly one fate.
    registered = sum(1 for pins in full if pins["in_trig"]) - record["unregistered_triggers"]
    check(len(triggers) == registered, f"{label}: {registered} registered triggers, "
          f"{len(triggers)} in the record")
    # Categories partition the decisions; the counters partition at every clock below
    # saturation; live_time never above real_time.
    check(all(trigger["accepted"] + trigger["pileup"] + trigger["vetoed"] == 1
              for trigger in decided), f"{label}: categories overlap")
    for cycle, out in enumerate(outs):
        if max(out[name] for name in om.COUNTERS[2:]) < p.count_max:
            if out["accepted_count"] + out["pileup_count"] + out["vetoed_count"] \
                    != out["trig_count"]:
                check(False, f"{label}: cycle {cycle}: counters do not partition {out}")
                break
        if out["live_time"] > out["real_time"]:
            check(False, f"{label}: cycle {cycle}: live_time above real_time")
            break
    # The model never read an unwritten line entry into a real record (it raises if it did),
    # and its inspection saw every registered clock once.
    inspected = [event["inspected"]["pin_cycle"] for event in events if event["inspected"]]
    check(len(inspected) == len(set(inspected)), f"{label}: a clock inspected twice")


def fate_counts(record):
    counts = {"D": 0, "F": 0, "R": 0, "P": 0}
    for trigger in record["triggers"]:
        counts[trigger["fate"]] += 1
    return counts


# ---------------------------------------------------------------------------------------------
# Pin sequences for the directed checks and random sessions.


class Lines:
    def __init__(self, params, **settings):
        self.params = params
        self.static = {name: 0 for name in om.SETTING_PINS}
        self.static.update(settings)
        self.lines = []

    def cycle(self, **pins):
        line = dict(self.static)
        line.update(pins)
        self.lines.append(line)
        return len(self.lines) - 1

    def reset(self, count=3):
        for _ in range(count):
            self.cycle(rst_n=0)

    def idle(self, count, **pins):
        for _ in range(count):
            self.cycle(**pins)

    def table(self, last, **marks):
        """Pins cycles 0 .. last of a table with T(t) = t: after reset and release, time_clear
        one clock before table cycle 0. `marks` maps a pin name to the table cycles it is high
        (or to {cycle: value} for a setting). Returns the line index of table cycle 0."""
        self.reset(3)
        self.idle(2)
        self.cycle(time_clear=1)
        base = len(self.lines)
        for cycle in range(last + 1):
            pins = {}
            for name, when in marks.items():
                if isinstance(when, dict):
                    if cycle in when:
                        self.static[name] = when[cycle]
                elif cycle in when:
                    pins[name] = 1
            self.cycle(**pins)
        return base


def play(params, lines, label):
    """The model on a pin sequence, checked against the reading."""
    block = om.Block(params)
    outs, trace = [], []
    for line in lines:
        outs.append(block.step(line))
        trace.append(block.events)
    compare(params, lines, label, (outs, trace))
    return outs, trace


def random_session(params, rng, cycles):
    """Random pins: settings in and out of range taken at flushes, triggers at random densities
    (runs, pairs, Poisson), veto pulses short and long, flush, reset, counters_clear,
    status_clear and time_clear."""
    p = params
    seq = Lines(p)

    def random_settings():
        def window():
            if rng.random() < 0.15:
                return int(rng.integers(0, 1 << p.window_pin_w))
            return int(rng.integers(0, min(p.window_max, 24) + 1))
        holdoff = int(rng.integers(0, 1 << p.holdoff_pin_w)) if rng.random() < 0.15 \
            else int(rng.integers(0, min(p.holdoff_max, 12) + 1))
        return {"pre_window": window(), "post_window": window(), "veto_holdoff": holdoff}

    seq.static.update(random_settings())
    seq.reset(int(rng.integers(1, 4)))
    rate = 0.1
    while len(seq.lines) < cycles:
        choice = rng.random()
        if choice < 0.05:
            rate = float(rng.choice([0.01, 0.05, 0.2, 0.5, 1.0]))
        elif choice < 0.08:
            seq.static.update(random_settings())
            for _ in range(int(rng.integers(1, 3))):
                seq.cycle(flush=1, in_trig=int(rng.random() < 0.5),
                          veto=int(rng.random() < 0.2))
        elif choice < 0.09:
            seq.static.update(random_settings())
            seq.reset(int(rng.integers(1, 4)))
        elif choice < 0.12:
            seq.cycle(counters_clear=1, in_trig=int(rng.random() < 0.5))
        elif choice < 0.14:
            seq.cycle(status_clear=1, flush=int(rng.random() < 0.5))
        elif choice < 0.17:
            seq.cycle(time_clear=1, in_trig=int(rng.random() < 0.5))
        elif choice < 0.22:
            for _ in range(int(rng.integers(1, 20))):
                seq.cycle(veto=1, in_trig=int(rng.random() < rate))
        else:
            for _ in range(int(rng.integers(1, 30))):
                seq.cycle(in_trig=int(rng.random() < rate))
    return seq.lines


# ---------------------------------------------------------------------------------------------
# Directed checks: the specification's figures, examples and tables.


def check_params():
    d, r = om.DEFAULT, om.REDUCED
    table = {"window_pin_w": (11, 5), "holdoff_pin_w": (11, 5), "window_w": (10, 4),
             "holdoff_w": (10, 4), "line_depth": (1024, 16), "line_addr_w": (10, 4),
             "record_w": (4, 4), "decision_lat": (4, 4)}
    for name, (default, reduced) in table.items():
        check(getattr(d, name) == default and getattr(r, name) == reduced,
              f"derived constant {name}: {getattr(d, name)}, {getattr(r, name)}")
    check(d.line_depth * d.record_w == 4096 and r.line_depth * r.record_w == 64,
          "line size 4,096 and 64 bits")
    check(r.generics() == {"WINDOW_MAX": 15, "HOLDOFF_MAX": 15, "COUNT_W": 6, "TIME_W": 48},
          f"reduced set {r}")
    for bad in ({"window_max": 0}, {"window_max": 1024}, {"holdoff_max": 0},
                {"count_w": 33}, {"time_w": 1}):
        try:
            om.Params(**bad)
            check(False, f"illegal parameters {bad} accepted")
        except ValueError:
            pass


def decisions_of(outs, base):
    """(table cycle, pileup, vetoed, stamp) of every decision on the pins."""
    return [(cycle - base, out["decision_pileup"], out["decision_vetoed"], out["decision_stamp"])
            for cycle, out in enumerate(outs) if out["decision_valid"]]


def check_overview(params):
    """Windows and veto (PRE 2, POST 3, HOLDOFF 2): triggers 10, 13, 19, 20, veto 16, 17; dead
    16 .. 19; decisions at 17 (10 pileup), 20 (13 accepted), 26 (19 vetoed), 27 (20 pileup)."""
    seq = Lines(params, pre_window=2, post_window=3, veto_holdoff=2)
    base = seq.table(30, in_trig=(10, 13, 19, 20), veto=(16, 17))
    outs, _ = play(params, seq.lines, "overview")
    _, record = golden(params, seq.lines)
    dead = sorted(cycle - base for cycle, why in record["dead"].items() if why)
    check(dead == [16, 17, 18, 19], f"overview {params}: dead clocks {dead}")
    check(decisions_of(outs, base) == [(17, 1, 0, 10), (20, 0, 0, 13), (26, 0, 1, 19),
                                       (27, 1, 0, 20)],
          f"overview {params}: decisions {decisions_of(outs, base)}")


def check_line_diagram(params):
    """A trigger every clock (PRE 2, POST 3), triggers 10 .. 13: records written in 12 .. 15,
    read in 15 .. 18 with post flags 1 1 1 0, decided in 16 .. 19, on the pins in 17 .. 20, all
    piled up; the first by post only, the last by pre only."""
    seq = Lines(params, pre_window=2, post_window=3, veto_holdoff=0)
    base = seq.table(30, in_trig=(10, 11, 12, 13))
    outs, trace = play(params, seq.lines, "line diagram")
    written = {cycle - base: event["inspected"]["pin_cycle"] - base
               for cycle, event in enumerate(trace) if event["inspected"]
               and 12 <= cycle - base <= 20}
    reads = {cycle - base: (event["read"]["pin_cycle"] - base, event["read"]["post"])
             for cycle, event in enumerate(trace) if event["read"] and event["read"]["pin_cycle"]
             is not None and 15 <= cycle - base <= 20}
    decided = {cycle - base: (event["decided"]["pin_cycle"] - base, event["decided"]["pre"],
                              event["decided"]["post"])
               for cycle, event in enumerate(trace) if event["decided"]}
    check(all(written[cycle] == cycle - 2 for cycle in range(12, 21)),
          f"line diagram {params}: records written {written}")
    check([reads[cycle] for cycle in range(15, 21)]
          == [(10, 1), (11, 1), (12, 1), (13, 0), (14, 0), (15, 0)],
          f"line diagram {params}: reads {reads}")
    check(decided == {16: (10, 0, 1), 17: (11, 1, 1), 18: (12, 1, 1), 19: (13, 1, 0)},
          f"line diagram {params}: decided {decided}")
    check(decisions_of(outs, base) == [(17 + k, 1, 0, 10 + k) for k in range(4)],
          f"line diagram {params}: decisions {decisions_of(outs, base)}")


def check_flush_table(params):
    """Flush with triggers pending: PRE 2, POST 4, HOLDOFF 0 before; PRE 1, POST 0 at the flush
    in 16; triggers 10, 13, 15, 16, 17, 18: decisions 18 (10 pileup), 21 (17 accepted), 22 (18
    pileup); trig_count 3; restart in 18 with R = 16; record 11 read in 17."""
    seq = Lines(params, pre_window=2, post_window=4, veto_holdoff=0)
    base = seq.table(30, in_trig=(10, 13, 15, 16, 17, 18), flush=(16,),
                     pre_window={16: 1}, post_window={16: 0})
    outs, trace = play(params, seq.lines, "flush table")
    check(decisions_of(outs, base) == [(18, 1, 0, 10), (21, 0, 0, 17), (22, 1, 0, 18)],
          f"flush table {params}: decisions {decisions_of(outs, base)}")
    restart = trace[base + 18]["restart"]
    check(restart is not None and restart["pin_cycle"] == base + 16 and restart["stamp"] == 16
          and restart["post"] == 0, f"flush table {params}: restart {restart}")
    check(trace[base + 17]["read"]["pin_cycle"] == base + 11
          and trace[base + 16]["read"] == {"pin_cycle": base + 10, "post": 1}
          and trace[base + 15]["inspected"]["pre"] == 0 == trace[base + 12]["inspected"]["pre"]
          and trace[base + 17]["inspected"]["pre"] == 1
          and trace[base + 19]["inspected"]["age_before"] == params.window_max
          and trace[base + 20]["inspected"]["pre"] == 1,
          f"flush table {params}: the inspection rows")
    check(outs[base + 30]["trig_count"] == 3 and outs[base + 30]["accepted_count"] == 1
          and outs[base + 30]["pileup_count"] == 2, f"flush table {params}: counters")
    _, record = golden(params, seq.lines)
    fates = {trigger["pin_cycle"] - base: trigger["fate"] for trigger in record["triggers"]}
    check(fates == {10: "D", 13: "F", 15: "F", 16: "F", 17: "D", 18: "D"},
          f"flush table {params}: fates {fates}")


def check_reset_table(params):
    """rst_n high at edges r and r+1: every output 0 up to r+2 and (but config_error) r+3;
    config_error in r+3 when the capture of r+1 clamps; real_time 1 in r+4, live_time 1 unless
    veto in r+1; earliest decision in r+5+POST, the trigger of r+1, stamp 0. The same after a
    reset pulse inside cycle r-1 that no edge sees, with triggers pending: every output 0 from
    that cycle on."""
    p = params
    for pulse in (0, 1):
        for veto in (0, 1):
            for post in (0, 3, p.window_max):
                seq = Lines(p, pre_window=p.window_max + 1, post_window=post, veto_holdoff=0)
                seq.reset(3)
                start = 0
                if pulse:
                    seq.idle(2)
                    seq.cycle(in_trig=1)
                    seq.idle(3, in_trig=1, counters_clear=1)
                    start = seq.cycle(rst_n=0, rst_n_pulse=1, in_trig=1)
                    r = len(seq.lines)      # rst_n rises in cycle r-1: edges r and r+1 see it
                    seq.idle(1, in_trig=1)  # cycles r-1 and r: not registered
                else:
                    r = len(seq.lines) + 1  # rst_n high from r-1: edges r and r+1 see it
                    seq.idle(2)             # cycles r-1 and r: not registered
                seq.cycle(in_trig=1, veto=veto)     # r+1: the first registered
                seq.idle(post + 10)
                outs, _ = play(p, seq.lines, f"reset table {pulse} {veto} {post}")
                quiet = all(not any(out.values()) for out in outs[start:r + 3])
                check(quiet and outs[r + 3]["config_error"] == 1
                      and not any(value for name, value in outs[r + 3].items()
                                  if name != "config_error")
                      and outs[r + 4]["real_time"] == 1
                      and outs[r + 4]["live_time"] == 1 - veto,
                      f"reset table {p}, pulse {pulse}: outputs after release")
                found = [(cycle - r, out["decision_stamp"], out["decision_vetoed"])
                         for cycle, out in enumerate(outs) if out["decision_valid"]
                         and cycle >= start]
                check(found == [(5 + post, 0, veto)],
                      f"reset table {p}, pulse {pulse}: decisions {found}")
    # Triggers in reset and in the release clocks are not registered.
    seq = Lines(p, pre_window=2, post_window=2)
    seq.reset(3)
    seq.cycle(rst_n=0, in_trig=1)
    seq.cycle(in_trig=1)
    seq.cycle(in_trig=1)
    seq.idle(12)
    outs, _ = play(p, seq.lines, "reset release")
    check(sum(out["decision_valid"] for out in outs) == 0, f"reset table {p}: release clocks")


def check_post_zero_table(params):
    """POST 0 (PRE 2, HOLDOFF 0), triggers 10 and 11: the bypass serves the read; decisions at
    14 (accepted) and 15 (pileup)."""
    seq = Lines(params, pre_window=2, post_window=0, veto_holdoff=0)
    base = seq.table(20, in_trig=(10, 11))
    outs, trace = play(params, seq.lines, "post zero table")
    check(trace[base + 12]["read"] == {"pin_cycle": base + 10, "post": 0}
          and trace[base + 12]["inspected"]["age_before"] == params.window_max
          and trace[base + 13]["inspected"]["pre"] == 1,
          f"post zero table {params}: bypass and inspection")
    check(decisions_of(outs, base) == [(14, 0, 0, 10), (15, 1, 0, 11)],
          f"post zero table {params}: decisions {decisions_of(outs, base)}")


def check_pair_table(params):
    """A pair one clock inside, on and outside a window (triggers 10 and 10 + g)."""
    rows = [(3, 3, 2, 1, 1), (3, 3, 3, 1, 1), (3, 3, 4, 0, 0), (1, 3, 2, 1, 0), (3, 1, 2, 0, 1),
            (1, 1, 1, 1, 1)]
    for pre, post, gap, first, second in rows:
        seq = Lines(params, pre_window=pre, post_window=post, veto_holdoff=0)
        base = seq.table(30, in_trig=(10, 10 + gap))
        outs, _ = play(params, seq.lines, f"pair table {pre} {post} {gap}")
        want = [(14 + post, first, 0, 10), (14 + post + gap, second, 0, 10 + gap)]
        check(decisions_of(outs, base) == want,
              f"pair table {params} PRE {pre} POST {post} g {gap}: {decisions_of(outs, base)}")


def check_veto_table(params):
    """PRE 1, POST 1, HOLDOFF 3; veto in 20, 21; triggers 21, 24, 25, 27: dead 20 .. 24;
    decisions 26 vetoed, 29 vetoed, 30 pileup, 32 accepted; live_time still in 23 .. 27 and
    counting from 28; a one-clock veto with HOLDOFF 0 makes its clock alone dead."""
    seq = Lines(params, pre_window=1, post_window=1, veto_holdoff=3)
    base = seq.table(40, in_trig=(21, 24, 25, 27), veto=(20, 21))
    outs, _ = play(params, seq.lines, "veto table")
    _, record = golden(params, seq.lines)
    dead = sorted(cycle - base for cycle, why in record["dead"].items() if why)
    check(dead == [20, 21, 22, 23, 24], f"veto table {params}: dead {dead}")
    check(decisions_of(outs, base) == [(26, 0, 1, 21), (29, 0, 1, 24), (30, 1, 0, 25),
                                       (32, 0, 0, 27)],
          f"veto table {params}: decisions {decisions_of(outs, base)}")
    live = [outs[base + cycle]["live_time"] for cycle in range(21, 30)]
    check(live[0] + 1 == live[1] and live[2:7] == [live[1]] * 5 and live[7] == live[1] + 1
          and live[8] == live[1] + 2, f"veto table {params}: live_time {live}")
    seq = Lines(params, pre_window=1, post_window=1, veto_holdoff=0)
    base = seq.table(30, veto=(20,), in_trig=(20, 21))
    outs, _ = play(params, seq.lines, "one-clock veto")
    check(decisions_of(outs, base) == [(25, 0, 1, 20), (26, 1, 0, 21)],
          f"one-clock veto {params}: {decisions_of(outs, base)}")


def check_counter_table(params):
    """counters_clear in cycle c: real_time reads 1 in c+3; the trigger counters hold only the
    decision on the pins in c+3 (which reads 1); status_clear in t clears sets for pins up to
    t-1, a clamp of the pins of t wins."""
    p = params
    # Triggers 10, 12, 14 with PRE 0, POST 2: decisions at 16 and 18 (piled), 20 (accepted).
    for clear in (16, 17, 18):
        seq = Lines(p, pre_window=0, post_window=2, veto_holdoff=0)
        base = seq.table(40, in_trig=(10, 12, 14), counters_clear=(clear,))
        outs, _ = play(p, seq.lines, f"counter table {clear}")
        after = outs[base + clear + 3]
        before = outs[base + clear + 2]
        lands = int(clear + 3 == 20)
        check(after["real_time"] == 1 and before["real_time"] > 1
              and after["trig_count"] == lands and after["accepted_count"] == lands
              and before["trig_count"] == (2 if clear < 18 else 3)
              and outs[base + 40]["trig_count"] == int(clear + 3 <= 20),
              f"counter table {p}: clear at {clear}: before {before}, after {after}")
    # status_clear against a clamping capture: with the flush (the set wins), one clock after.
    for delay in (0, 1, 2):
        seq = Lines(p, pre_window=0, post_window=0, veto_holdoff=0)
        base = seq.table(20)
        seq.lines[base + 5].update(flush=1, pre_window=p.window_max + 1)
        for cycle in range(base + 6, len(seq.lines)):
            seq.lines[cycle]["pre_window"] = p.window_max + 1
        seq.lines[base + 5 + delay]["status_clear"] = 1
        outs, _ = play(p, seq.lines, f"status clear {delay}")
        flags = [outs[base + 5 + k]["config_error"] for k in range(1, 6)]
        want = {0: [0, 1, 1, 1, 1], 1: [0, 1, 0, 0, 0], 2: [0, 1, 1, 0, 0]}[delay]
        check(flags == want, f"status clear {p} delay {delay}: config_error {flags}")


def check_time_table(params):
    """The stamp is T of the trigger's pins clock with time_clear between the trigger and its
    decision, on the trigger's own clock (its stamp stays, the next is 0) and held high."""
    seq = Lines(params, pre_window=0, post_window=5, veto_holdoff=0)
    base = seq.table(60, in_trig=(10, 12, 20, 30, 31, 40), time_clear=(11, 20, 33, 34, 35))
    outs, _ = play(params, seq.lines, "time table")
    stamps = [stamp for _, _, _, stamp in decisions_of(outs, base)]
    check(stamps == [10, 0, 8, 9, 10, 4],
          f"time table {params}: stamps {stamps}")


def check_capture_holdoff(params):
    """A hold-off running at a capture runs out with its old length; the new HOLDOFF applies
    from the first veto clock at or after the capture clock (a veto in the flush clock)."""
    p = params
    seq = Lines(p, pre_window=0, post_window=0, veto_holdoff=6)
    base = seq.table(60, veto=(10, 30), flush=(12, 30), veto_holdoff={12: 1})
    _, record = golden(p, seq.lines)
    dead = sorted(cycle - base for cycle, why in record["dead"].items() if why)
    check(dead == list(range(10, 17)) + [30, 31], f"capture hold-off {p}: dead {dead}")
    play(p, seq.lines, "capture hold-off")


def check_saturation(params):
    """Counters stop at all ones and stay; a clear restarts them."""
    p = om.Params(window_max=params.window_max, holdoff_max=params.holdoff_max, count_w=3,
                  time_w=params.time_w)
    seq = Lines(p, pre_window=0, post_window=0, veto_holdoff=0)
    seq.reset(3)
    seq.idle(2)
    for _ in range(20):
        seq.cycle(in_trig=1)
    seq.idle(10)
    clear = seq.cycle(counters_clear=1)
    seq.idle(10)
    outs, _ = play(p, seq.lines, "saturation")
    check(all(outs[clear][name] == 7 for name in om.COUNTERS if name not in
              ("pileup_count", "vetoed_count")) and outs[clear + 3]["real_time"] == 1,
          f"saturation {p}: {outs[clear]}")


def main():
    check_params()
    for params in (om.DEFAULT, om.REDUCED):
        check_overview(params)
        check_line_diagram(params)
        check_flush_table(params)
        check_reset_table(params)
        check_post_zero_table(params)
        check_pair_table(params)
        check_veto_table(params)
        check_counter_table(params)
        check_time_table(params)
        check_capture_holdoff(params)
        check_saturation(params)
        rng = np.random.default_rng(6161 if params is om.DEFAULT else 6162)
        totals = {"D": 0, "F": 0, "R": 0, "P": 0}
        piled = vetoed = 0
        for session in range(6):
            lines = random_session(params, rng, 3000)
            _, _, record = compare(params, lines, f"random session {session}")
            for fate, count in fate_counts(record).items():
                totals[fate] += count
            piled += sum(trigger["pileup"] for trigger in record["triggers"])
            vetoed += sum(trigger["vetoed"] for trigger in record["triggers"])
        print(f"random sessions {params}: {sum(totals.values())} triggers, {totals['D']} decided "
              f"({piled} piled up, {vetoed} vetoed), {totals['F']} dropped by a flush, "
              f"{totals['R']} by a reset")
    if FAILURES:
        print(f"check_model: {len(FAILURES)} failures")
        return 1
    print("PASS pileup-model: cycle model equals the trigger-list reading on every output every "
          "cycle; examples and cycle tables; one decision per trigger at POST + 4; counters "
          "partition")
    return 0


if __name__ == "__main__":
    sys.exit(main())
