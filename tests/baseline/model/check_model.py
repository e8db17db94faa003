"""opah_baseline model checks: the cycle model against an independent reading of
doc/baseline.rst at sample level (every sample with its withdraw, hold and admission decision in
pins-cycle terms, the window as a plain list of the admitted samples, its mean as an exact
fraction, the restored value by rounding that fraction half up; mapped to cycles by the fixed
latency, the flush and reset rules and the sticky-flag rule), the derived constants and the
extreme windows, the rounding and self-gating formulas against exact rationals, the window unit
against a plain sum, the specification's cycle tables, the shut limit (its counter table, the
Bound table, the Bound with triggers worked out from the pins alone, trigger trains, the
counter's rules, the decision slot of a restart), and random sessions. Exits non-zero on
failure."""

import bisect
import math
import sys
from fractions import Fraction

import numpy as np

import opah_baseline_model as om

FAILURES = []
HALF = Fraction(1, 2)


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
# The pins are cut into epochs (the runs of cycles whose pins the block registers: rst_n high in
# that cycle and the two before, after a reset) and each epoch into segments at its captures (the
# epoch's first cycle and every flush cycle), each with the settings of its capture clamped. In a
# segment, cycle by cycle t in pin terms: the window is the list of the samples admitted so far
# whose admission landed by the s1 clock of t (samples up to t - 2 - G); t withdraws when it has
# a trigger or, with the window full, abs(x - mean) > T; t is held when a withdraw came in
# t - H .. t - 1; t is admitted when valid, neither withdrawn nor held, and no withdraw comes in
# t .. t + G. The shut limit counts the self-gating samples without a trigger and not within H
# after a trigger, since the segment's start, the last sample taken (neither withdrawn nor held
# in its own clock) or the last restart; the SHUT_LIMIT-th empties the window from cycle t + 2,
# after the sample of t - 1 - G is decided, and no withdraw up to and including it holds a later
# sample. Every sample is restored against the window of the samples admitted before it, and
# leaves G + 3 clocks after its pins cycle unless the flush that ends its segment comes within
# G + 1 clocks of it (dropped) or a reset or the end of the pins comes first (cut).


def registered_cycles(pins):
    """Cycles whose pins the block registers: rst_n high in the cycle and the two before, with a
    reset seen earlier. A reset pulse inside a cycle leaves rst_n high at the edge that ends it,
    the synchronizer's first: the cycle after the next is registered."""
    registered = []
    seen = False
    for cycle, line in enumerate(pins):
        if not line["rst_n"]:
            seen = True
        registered.append(seen and cycle >= 2 and bool(
            line["rst_n"] and pins[cycle - 1]["rst_n"]
            and (pins[cycle - 2]["rst_n"] or pins[cycle - 2].get(om.RESET_PULSE, 0))))
    return registered


def runs(flags):
    """Runs of True as (first, last)."""
    out = []
    start = None
    for index, flag in enumerate(flags):
        if flag and start is None:
            start = index
        if not flag and start is not None:
            out.append((start, index - 1))
            start = None
    if start is not None:
        out.append((start, len(flags) - 1))
    return out


def settings_of(params, pins):
    """The working values of a capture from the pins of one clock, and whether it clamped."""
    p = params
    values = {
        "N": min(pins["avg_log2"], p.avg_log2_max),
        "T": pins["gate_threshold"],
        "H": min(pins["gate_hold"], p.hold_max),
        "G": min(pins["pre_guard"], p.pre_guard_max),
    }
    clamped = int(pins["avg_log2"] > p.avg_log2_max or pins["gate_hold"] > p.hold_max
                  or pins["pre_guard"] > p.pre_guard_max)
    return values, clamped


def round_half_up(value):
    """The integer nearest a Fraction, halves towards plus infinity."""
    return math.floor(value + HALF)


def golden(params, lines):
    """Outputs of every cycle from the sample-level reading, and the record of every epoch,
    segment and sample."""
    p = params
    a = p.avg_log2_max
    pins = [full_pins(p, line) for line in lines]
    length = len(pins)
    registered = registered_cycles(pins)
    zero = {name: 0 for name in om.OUTPUT_PINS}
    outputs = [dict(zero) for _ in range(length)]
    record = {"segments": [], "samples": [], "withdraws": [], "unregistered": [],
              "discarded": [], "clamps": [], "restarts": [], "epochs": runs(registered)}
    for cycle, line in enumerate(pins):
        if line["in_valid"] and not registered[cycle]:
            record["unregistered"].append(cycle)

    for first, last in record["epochs"]:
        captures = [first] + [c for c in range(first + 1, last + 1) if pins[c]["flush"]]
        out_at = {}             # output cycle -> sample record
        changes = []            # (clock from which it holds, full, b): window registers
        clamp_cycles = []
        for index, start in enumerate(captures):
            stop = captures[index + 1] if index + 1 < len(captures) else last + 1
            ends_in_flush = index + 1 < len(captures)
            values, clamped = settings_of(p, pins[start])
            n, t_thr, hold, guard = values["N"], values["T"], values["H"], values["G"]
            width = 1 << n
            segment = {"epoch": (first, last), "start": start, "stop": stop,
                       "flush": bool(pins[start]["flush"]), "values": values,
                       "clamped": clamped, "samples": []}
            record["segments"].append(segment)
            if clamped:
                clamp_cycles.append(start)
                record["clamps"].append(start)
            changes.append((start + 2 if start > first else first, 0, 0))
            window = []         # the admitted samples in order (a plain list)
            withdraws = set()
            last_withdraw = None    # the last withdraw that started a hold
            last_trigger = None
            shut_count = 0          # self-gating samples outside trigger holds since a taken one
            samples = []
            applied = 0

            def window_state():
                values_in = window[-width:]
                total = sum(values_in)
                return len(window) >= width, total, total << (a - n)

            def apply(upto):
                """Decide, restore and admit the segment's samples up to pins cycle `upto`."""
                nonlocal applied
                while applied < len(samples) and samples[applied]["cycle"] <= upto:
                    sample = samples[applied]
                    applied += 1
                    u = sample["cycle"]
                    sample["withdrawn"] = any(w in withdraws for w in range(u, u + guard + 1))
                    sample["admit"] = int(sample["pre_admit"] and not sample["withdrawn"])
                    full, total, baseline = window_state()
                    if full:
                        exact = round_half_up(Fraction(sample["x"]) - Fraction(total, width))
                        out = min(max(exact, p.data_min), p.data_max)
                        sample["sat"] = int(out != exact)
                        sample["out"] = out
                    else:
                        sample["sat"] = 0
                        sample["out"] = sample["x"]
                    sample["full"] = int(full)
                    sample["baseline"] = baseline
                    out_cycle = u + guard + 3
                    if ends_in_flush and u >= stop - 1 - guard:
                        sample["fate"] = "dropped"
                    elif out_cycle > last:
                        sample["fate"] = "cut"
                    else:
                        sample["fate"] = "out"
                        sample["out_cycle"] = out_cycle
                        out_at[out_cycle] = sample
                    if sample["admit"] and sample["fate"] != "dropped":
                        window.append(sample["x"])
                        full_after, _, baseline_after = window_state()
                        changes.append((out_cycle, int(full_after), baseline_after))

            for cycle in range(start, stop):
                line = pins[cycle]
                apply(cycle - 2 - guard)
                if line["flush"]:
                    if line["in_valid"]:
                        record["discarded"].append(cycle)
                    continue
                full, total, _ = window_state()
                valid = line["in_valid"]
                trig = line["in_trig"]
                self_gate = bool(valid and full
                                 and abs(Fraction(line["in_data"]) - Fraction(total, width))
                                 > t_thr)
                withdraw = bool(trig or self_gate)
                held = last_withdraw is not None and cycle - last_withdraw <= hold
                in_trig_hold = last_trigger is not None and cycle - last_trigger <= hold
                check(held or not in_trig_hold,
                      f"reading: pins cycle {cycle} in a trigger's hold and not held")
                pre_admit = bool(valid and not withdraw and not held)
                # Shut limit: the SHUT_LIMIT-th self-gating sample outside trigger holds since
                # the last sample taken restarts the window and ends the hold; a trigger, its
                # hold, a gap and a held sample within T leave the count.
                restart = False
                if pre_admit:
                    shut_count = 0
                elif self_gate and not trig and not in_trig_hold:
                    shut_count += 1
                    # (The epoch's last slot has no s1 clock: a reset or the end comes first.)
                    if shut_count == p.shut_limit and cycle < last:
                        restart = True
                        shut_count = 0
                if withdraw:
                    withdraws.add(cycle)
                    record["withdraws"].append({"cycle": cycle, "trig": trig,
                                                "self_gate": int(self_gate), "valid": valid,
                                                "in_hold": int(held)})
                if withdraw and not restart:
                    last_withdraw = cycle
                if trig:
                    last_trigger = cycle
                if valid:
                    sample = {"cycle": cycle, "x": line["in_data"], "trig": trig,
                              "self_gate": int(self_gate), "held": int(held),
                              "in_trig_hold": int(in_trig_hold), "restart": int(restart),
                              "pre_admit": int(pre_admit), "guard": guard,
                              "counted": int(bool(self_gate and not trig and not in_trig_hold)),
                              "n": n, "segment": len(record["segments"]) - 1,
                              "out_cycle": None}
                    samples.append(sample)
                if restart:
                    # The window restarts at the edge ending this s1 clock (empty from cycle
                    # cycle + 2), after the decision slot of this clock, pins cycle
                    # cycle - 1 - G, which must not be admitted; the line keeps its marks.
                    apply(cycle - 1 - guard)
                    decided = [sample for sample in samples
                               if sample["cycle"] == cycle - 1 - guard]
                    check(not any(sample["admit"] for sample in decided),
                          f"reading: the decision slot of the restart of pins cycle {cycle} "
                          "is admitted")
                    window.clear()
                    last_withdraw = None
                    changes.append((cycle + 2, 0, 0))
                    record["restarts"].append(cycle)
            apply(stop)
            segment["samples"] = samples
            record["samples"] += samples

        # The outputs of the epoch, cycle by cycle.
        changes.sort(key=lambda change: change[0])
        change_index = 0
        full_now, baseline_now = 0, 0
        data, sat = 0, 0
        sat_flag, config_flag = 0, 0
        for cycle in range(first, last + 1):
            out = outputs[cycle]
            if cycle == first:
                continue        # reset values: no edge of the running block yet
            # The registers of the clock before (cycle - 1): what the window held then.
            while change_index < len(changes) and changes[change_index][0] <= cycle - 1:
                _, full_now, baseline_now = changes[change_index]
                change_index += 1
            out["baseline_valid"] = full_now
            out["baseline_value"] = baseline_now
            sample = out_at.get(cycle)
            if sample is not None:
                data, sat = sample["out"], sample["sat"]
                out["out_valid"] = 1
                out["out_trig"] = sample["trig"]
                out["out_admitted"] = sample["admit"]
                out["restored_ok"] = sample["full"]
            out["out_data"] = data
            out["out_sat"] = sat
            clear = cycle - 2 >= first and pins[cycle - 2]["status_clear"]
            sat_set = sample is not None and sample["sat"]
            config_set = cycle - 2 in clamp_cycles
            sat_flag = 1 if sat_set else (0 if clear else sat_flag)
            config_flag = 1 if config_set else (0 if clear else config_flag)
            out["sat_sticky"] = sat_flag
            out["config_error"] = config_flag
    return outputs, record


def compare(params, lines, label, played=None):
    """Play the pins through the cycle model (or take `played`: (outputs, events)) and compare
    every output of every cycle with the reading. Returns (outputs, events, record)."""
    outputs, events = played if played is not None else om.play(params, lines)
    expected, record = golden(params, lines)
    mismatches = 0
    for cycle, (got, want) in enumerate(zip(outputs, expected)):
        for name in om.OUTPUT_PINS:
            if got[name] != want[name]:
                mismatches += 1
                if mismatches <= 3:
                    check(False, f"{label}: cycle {cycle} {name} model {got[name]}, reading "
                          f"{want[name]}")
    check(len(outputs) == len(expected), f"{label}: {len(outputs)} cycles played")
    check(mismatches == 0, f"{label}: {mismatches} output mismatches in total")
    return outputs, events, record


# ---------------------------------------------------------------------------------------------
# Pins for the checks: a reset, the release, then samples.


class Pins:
    """A list of pin dicts built clock by clock, settings held between changes."""

    def __init__(self, params, **settings):
        self.params = params
        self.static = {"avg_log2": 0, "gate_threshold": params.threshold_max, "gate_hold": 0,
                       "pre_guard": 0}
        self.static.update(settings)
        self.lines = []

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        line.update(pins)
        self.lines.append(line)

    def start(self, **settings):
        """A reset and the release: the next cycle is r+1, the first registered."""
        self.static.update(settings)
        for _ in range(3):
            self.cycle(rst_n=0)
        self.cycle()
        self.cycle()

    def samples(self, values, trig=()):
        trig = set(trig)
        for offset, value in enumerate(values):
            if value is None:
                self.cycle(in_trig=int(offset in trig))
            else:
                self.cycle(in_valid=1, in_data=value, in_trig=int(offset in trig))

    def idle(self, cycles):
        for _ in range(cycles):
            self.cycle()

    @property
    def now(self):
        return len(self.lines)


def snapshots(params, lines):
    """Play the pins and record, for every cycle, the state during it (s1, the line, s2, the hold
    counter, the window registers) and the outputs."""
    block = om.Block(params)
    rows = []
    for line in lines:
        state = {
            "s1": block.s1.pin_cycle if block.s1.valid else None,
            "line": [(entry.pin_cycle if entry.valid else None, entry.admit)
                     for entry in block.guard.line],
            "s2": (block.guard.s2.pin_cycle if block.guard.s2.valid else None,
                   block.guard.s2.admit),
            "hold": block.gate.hold,
            "S": block.window.sum,
            "b": block.window.baseline,
            "full": block.window.full,
            "K": block.window.count,
        }
        state["out"] = block.step(line)
        state["events"] = block.events
        rows.append(state)
    return rows


def table_slots(text, letters):
    """Parse a table row of slots: '.' empty, a letter a sample (its pins cycle), '*' cleared
    admit. Returns [(pin cycle or None, admit)]."""
    slots = []
    for token in text.split():
        if token == ".":
            slots.append((None, None))
        else:
            slots.append((letters[token.rstrip("*")], int(not token.endswith("*"))))
    return slots


def table_ints(text):
    return [None if token == "." else int(token) for token in text.split()]


# ---------------------------------------------------------------------------------------------
# The derived constants, widths and formulas.


def check_derived():
    tables = {
        "default": (om.DEFAULT, {"S_W": 26, "DIFF_W": 27, "N_W": 4, "G_W": 5, "H_W": 10,
                                 "SHUT_W": 12, "AVG_PIN_W": 5, "GUARD_PIN_W": 6, "HOLD_PIN_W": 11,
                                 "RING_SAMPLES": 1024, "RAM_DEPTH": 512, "RAM_WIDTH": 32,
                                 "LATENCY_EXTRA": 3}),
        "reduced": (om.REDUCED, {"S_W": 11, "DIFF_W": 12, "N_W": 2, "G_W": 2, "H_W": 4,
                                 "SHUT_W": 5, "AVG_PIN_W": 3, "GUARD_PIN_W": 3, "HOLD_PIN_W": 5,
                                 "RING_SAMPLES": 8, "RAM_DEPTH": 4, "RAM_WIDTH": 16,
                                 "LATENCY_EXTRA": 3}),
    }
    for name, (params, want) in tables.items():
        got = params.derived()
        for key, value in want.items():
            check(got[key] == value, f"derived {name} {key} = {got[key]}, table {value}")
        check(params.ram_depth * params.ram_width == (16384 if name == "default" else 64),
              f"derived {name}: memory bits")
        # Each setting pin holds a value beyond its range: max + 1 and all ones.
        for pin, top in (("avg_log2", params.avg_log2_max), ("gate_hold", params.hold_max),
                         ("pre_guard", params.pre_guard_max)):
            width = om.pin_widths(params)[pin]
            check(top + 1 < (1 << width), f"derived {name}: {pin} pin cannot hold max + 1")
            check(om.value_w(top) == width - 1, f"derived {name}: {pin} pin width")
    check(om.DEFAULT.generics() == {"DATA_W": 16, "AVG_LOG2_MAX": 10, "PRE_GUARD_MAX": 31,
                                    "HOLD_MAX": 1023, "SHUT_LIMIT": 4096}, "default parameters")
    check(om.REDUCED.generics() == {"DATA_W": 8, "AVG_LOG2_MAX": 3, "PRE_GUARD_MAX": 3,
                                    "HOLD_MAX": 15, "SHUT_LIMIT": 32}, "reduced parameters")
    # SHUT_LIMIT: PRE_GUARD_MAX + 1 .. 2^20, whatever HOLD_MAX (a limit below HOLD_MAX is
    # legal); the shut counter (0 .. SHUT_LIMIT - 1) in SHUT_W bits.
    check(om.SHUT_LIMIT_MAX == 1 << 20, "SHUT_LIMIT_MAX is 2^20")
    for pre_guard_max, hold_max in ((3, 15), (31, 1023), (63, 1), (1, 65534), (1, 65535),
                                    (7, 6), (7, 5), (1, 15), (3, 1)):
        lowest = pre_guard_max + 1
        for limit in (lowest - 1, lowest, lowest + 1, hold_max + 1, hold_max + 2, 65536, 65537,
                      1 << 20, (1 << 20) + 1):
            legal = lowest <= limit <= 1 << 20
            try:
                params = om.Params(data_w=8, avg_log2_max=3, pre_guard_max=pre_guard_max,
                                   hold_max=hold_max, shut_limit=limit)
            except ValueError:
                check(not legal, f"SHUT_LIMIT {limit} refused with HOLD_MAX {hold_max}, "
                      f"PRE_GUARD_MAX {pre_guard_max}")
                continue
            check(legal, f"SHUT_LIMIT {limit} taken with HOLD_MAX {hold_max}, PRE_GUARD_MAX "
                  f"{pre_guard_max}")
            check(params.shut_w == om.value_w(limit - 1) and params.derived()["SHUT_W"]
                  == params.shut_w and (limit - 1) < (1 << params.shut_w)
                  and (limit - 1) >= (1 << (params.shut_w - 1)), f"SHUT_W at SHUT_LIMIT {limit}")
    check(om.Params(shut_limit=65536).shut_w == 16 and om.Params(shut_limit=1 << 20).shut_w == 20
          and om.Params(hold_max=30, shut_limit=33).shut_w == 6
          and om.Params(pre_guard_max=1, shut_limit=2).shut_w == 1,
          "SHUT_W at 65536, 2^20, 33 and 2")
    # The gate alone takes 2 .. 2^20 at any widths.
    for limit in (0, 1, 2, 3, 1 << 20, (1 << 20) + 1):
        try:
            gate = om.Gate(om.REDUCED, shut_limit=limit)
        except ValueError:
            check(not 2 <= limit <= 1 << 20, f"the gate alone refuses SHUT_LIMIT {limit}")
            continue
        check(2 <= limit <= 1 << 20 and gate.shut_limit == limit,
              f"the gate alone takes SHUT_LIMIT {limit}")


def check_widths(params):
    """The extreme windows: S of 2^A samples at either end fits S_W, b too; x 2^A - b and the
    restore sum fit DIFF_W; q within D + 1 bits."""
    p = params
    a = p.avg_log2_max
    low = p.data_min << a
    high = p.data_max << a
    check(low == p.s_min, f"{p}: the window of -2^(D-1) is S_W's lower end")
    check(high <= p.s_max, f"{p}: the window of 2^(D-1) - 1 fits S_W")
    for n in range(a + 1):
        for total in (p.data_min << n, p.data_max << n):
            baseline = total << (a - n)
            check(p.s_min <= baseline <= p.s_max, f"{p}: b at N = {n} fits S_W")
            for x in (p.data_min, p.data_max):
                diff = (x << a) - baseline
                check(om.to_signed(diff, p.diff_w) == diff, f"{p}: x 2^A - b wraps")
                rsum = diff + (1 << (a - 1))
                check(om.to_signed(rsum, p.diff_w) == rsum, f"{p}: restore sum wraps")
                q = rsum >> a
                check(-((1 << p.data_w) - 1) <= q <= (1 << p.data_w) - 1,
                      f"{p}: q = {q} beyond D + 1 bits")
    # Through the window unit: 3 x 2^A admissions at each end, then the other end.
    for n in (a, max(a - 1, 0), 0):
        window = om.Window(p)
        plain = []
        for value in [p.data_min] * (3 << a) + [p.data_max] * (3 << a) + [p.data_min] * (1 << a):
            window.step(1, value, n, 0, 1)
            plain.append(value)
        check(window.sum == sum(plain[-(1 << n):]), f"{p}: full-scale window at N = {n}")
        if n == a:
            check(window.sum == p.s_min, f"{p}: S at its lower end at N = A")


def check_rounding(params, rng):
    """q = floor((x 2^A + 2^(A-1) - b) / 2^A) against round half up of x - S / 2^N in exact
    rationals: exhaustive over x and S at the reduced set, random and at the half boundaries at
    the default; the self-gating test against abs(x - S / 2^N) > T."""
    p = params
    a = p.avg_log2_max
    for n in range(a + 1):
        width = 1 << n
        s_low, s_high = p.data_min * width, p.data_max * width
        if p.data_w <= 8:
            # Exhaustive in integers: q against floor of the doubled exact value.
            xs = np.arange(p.data_min, p.data_max + 1, dtype=np.int64)[:, None]
            ss = np.arange(s_low, s_high + 1, dtype=np.int64)[None, :]
            baseline = ss << (a - n)
            q = ((xs << a) + (1 << (a - 1)) - baseline) >> a
            doubled = np.floor_divide(2 * (xs * width - ss) + width, 2 * width)
            check(bool(np.array_equal(q, doubled)), f"{p}: rounding at N = {n} (exhaustive)")
            pairs = [(int(x), int(s)) for x, s in zip(rng.integers(p.data_min, p.data_max + 1,
                                                                  400),
                                                      rng.integers(s_low, s_high + 1, 400))]
        else:
            pairs = [(int(x), int(s)) for x, s in zip(rng.integers(p.data_min, p.data_max + 1,
                                                                  3000),
                                                      rng.integers(s_low, s_high + 1, 3000))]
        # Exact halves and one step either side.
        for x in (p.data_min, -1, 0, 1, p.data_max):
            for s in (x * width - width // 2, x * width - width // 2 - 1,
                      x * width - width // 2 + 1, x * width, x * width + width // 2):
                if s_low <= s <= s_high:
                    pairs.append((x, s))
        for x, s in pairs:
            baseline = s << (a - n)
            exact = round_half_up(Fraction(x) - Fraction(s, width))
            out, sat = om.restore(p, x, 1, baseline)
            want = min(max(exact, p.data_min), p.data_max)
            check(out == want and sat == int(want != exact),
                  f"{p}: restore x {x} S {s} N {n}: {out}/{sat}, exact {exact}")
            for t_thr in (0, 1, abs(x - s // width), abs(x - s // width) + 1, p.threshold_max):
                if t_thr > p.threshold_max:
                    continue
                want_gate = abs(Fraction(x) - Fraction(s, width)) > t_thr
                check(om.exceeds(p, x, baseline, t_thr) == int(want_gate),
                      f"{p}: self-gating x {x} S {s} N {n} T {t_thr}")
    # Halves go towards plus infinity.
    if a >= 1:
        one = 1 << a
        check(om.restore(p, 0, 1, one * 5 // 2)[0] == -2, f"{p}: -2.5 rounds to -2")
        check(om.restore(p, 5, 1, one * 5 // 2)[0] == 3, f"{p}: 2.5 rounds to 3")


def check_window(params, rng):
    """The window unit against a plain list of its admitted samples: every N, admissions every
    clock, every other clock and at random, restarts with a new N, long full-scale runs; S is
    the sum of the last min(K, 2^N), b = S 2^(A-N), full at the 2^N-th admission; the RAM is
    never read and written in one clock (the model raises) and never gives a stale word."""
    p = params
    a = p.avg_log2_max
    for n in range(a + 1):
        for pattern in ("every", "other", "random", "fullscale"):
            window = om.Window(p)
            epoch = 1
            plain = []
            clocks = (4 << a) + 60 if pattern != "fullscale" else (6 << a)
            for clock in range(clocks):
                if pattern == "every":
                    admit = 1
                elif pattern == "other":
                    admit = clock % 2
                elif pattern == "random":
                    admit = int(rng.random() < 0.6)
                else:
                    admit = 1
                if pattern == "fullscale":
                    value = p.data_min if (clock >> a) % 2 == 0 else p.data_max
                else:
                    value = int(rng.integers(p.data_min, p.data_max + 1))
                restart = int(pattern == "random" and rng.random() < 0.002)
                window.step(admit, value, n, restart, epoch)
                if restart:
                    epoch += 1
                    plain = []
                elif admit:
                    plain.append(value)
                width = 1 << n
                want = sum(plain[-width:])
                if not check(window.sum == want and window.baseline == want << (a - n)
                             and window.full == int(len(plain) >= width)
                             and window.count == len(plain),
                             f"{p}: window N {n} {pattern} clock {clock}: S {window.sum}, "
                             f"plain {want}"):
                    break
    # A restart with a new N mid-stream, the ring's old words left in place.
    window = om.Window(p)
    epoch = 1
    for n in [a, 2 if a >= 2 else a, a, 0, 1, a]:
        plain = []
        for _ in range((1 << a) + 7):
            value = int(rng.integers(p.data_min, p.data_max + 1))
            window.step(1, value, n, 0, epoch)
            plain.append(value)
            if rng.random() < 0.3:
                window.step(0, 0, n, 0, epoch)
        check(window.sum == sum(plain[-(1 << n):]), f"{p}: window after a restart, N {n}")
        window.step(0, 0, n, 1, epoch)
        epoch += 1
        check(window.sum == 0 and window.full == 0 and window.count == 0,
              f"{p}: restart empties the window")


def check_ring_table():
    """The ring table at N = 2: writes at odd, reads at even admissions, the leaving sample and
    its source; admissions every clock and any clocks apart."""
    write = [None, 0, None, 1, None, 2, None, 3, None]
    read = [None, None, 0, None, 1, None, 2, None, 3]
    source = ["empty"] * 4 + ["read", "odd", "read", "odd", "read"]
    for params in (om.REDUCED, om.DEFAULT):
        for gap in (0, 1, 3):
            window = om.Window(params)
            values = [10 + 3 * k for k in range(9)]
            got_write, got_read, got_leave, got_source = [], [], [], []
            for k, value in enumerate(values):
                window.step(1, value, 2, 0, 1)
                got_write.append(window.trace["write"])
                got_read.append(window.trace["read"])
                got_leave.append(window.trace["leave"][0])
                got_source.append(window.trace["leave"][1])
                for _ in range(gap):
                    window.step(0, 0, 2, 0, 1)
            want_leave = [0, 0, 0, 0] + values[:5]
            check(got_write == write and got_read == read and got_leave == want_leave
                  and got_source == source,
                  f"ring table {params} gap {gap}: write {got_write} read {got_read} "
                  f"leave {got_leave} from {got_source}")


# ---------------------------------------------------------------------------------------------
# The specification's cycle tables.


def check_trigger_table(params):
    """Trigger on sample e (pins cycle 4), G = 2, H = 2, window full, T = 2^D - 1."""
    pins = Pins(params, avg_log2=0, gate_hold=2, pre_guard=2)
    pins.start()
    pins.samples([5, 6])
    pins.idle(8)
    base = pins.now
    letters = {letter: base + index for index, letter in enumerate("abcdefghij")}
    pins.samples([1, 2, 3, 4, 5, 6, 7, 8, 9, 10], trig=[4])
    pins.idle(6)
    rows = snapshots(params, pins.lines)
    want = {
        "s1": ". a b c d e f g h i j . .",
        "entry1": ". . a b c d e* f* g* h i j .",
        "entry2": ". . . a b c d* e* f* g* h i j",
        "s2": ". . . . a b c* d* e* f* g* h i",
    }
    hold = table_ints("0 0 0 0 0 0 2 1 0 0 0 0 0")
    out_valid = table_ints("0 0 0 0 0 1 1 1 1 1 1 1 1")
    out_admitted = table_ints("0 0 0 0 0 1 1 0 0 0 0 0 1")
    out_trig = table_ints("0 0 0 0 0 0 0 0 0 1 0 0 0")
    for column in range(13):
        row = rows[base + column]
        s1 = table_slots(want["s1"], letters)[column][0]
        check(row["s1"] == s1, f"trigger table cycle {column}: s1 {row['s1']}, table {s1}")
        for index, key in ((0, "entry1"), (1, "entry2")):
            slot = table_slots(want[key], letters)[column]
            got = row["line"][index]
            if slot[0] is None:
                check(got[0] is None, f"trigger table cycle {column}: {key} {got}, empty")
            else:
                check(got == slot, f"trigger table cycle {column}: {key} {got}, table {slot}")
        slot = table_slots(want["s2"], letters)[column]
        got = row["s2"]
        check(got[0] == slot[0] and (slot[0] is None or got[1] == slot[1]),
              f"trigger table cycle {column}: s2 {got}, table {slot}")
        check(row["hold"] == hold[column], f"trigger table cycle {column}: hold {row['hold']}")
        out = row["out"]
        check(out["out_valid"] == out_valid[column] and out["out_admitted"]
              == out_admitted[column] and out["out_trig"] == out_trig[column],
              f"trigger table cycle {column}: outputs {out}")
    withdraws = [c for c, row in enumerate(rows) if row["events"]["withdraw"]]
    check(withdraws == [base + 5], f"trigger table: withdraw in cycles {withdraws}")
    compare(params, pins.lines, "trigger table")


def check_selfgate_table(params):
    """Self-gating, G = 1, H = 1, N = 1, T = 10, the window holding 100, 100."""
    if params.data_max < 130:
        return
    a = params.avg_log2_max
    pins = Pins(params, avg_log2=1, gate_threshold=10, gate_hold=1, pre_guard=1)
    pins.start()
    pins.samples([100, 100])
    pins.idle(8)
    base = pins.now
    pins.samples([104, 98, 130, 110, 101, 100])
    pins.idle(8)
    rows = snapshots(params, pins.lines)
    letters = {str(value): base + index for index, value in
               enumerate([104, 98, 130, 110, 101, 100])}
    s_row = table_ints("200 200 200 200 204 204 204 204 205 201 201")
    hold = table_ints("0 0 0 0 1 0 0 0 0 0 0")
    entry1 = table_slots(". . 104 98 130* 110* 101 100 . . .", letters)
    s2 = table_slots(". . . 104 98* 130* 110* 101 100 . .", letters)
    out_data = table_ints(". . . . 4 -4 28 8 -1 -2 .")
    out_admitted = table_ints(". . . . 1 0 0 0 1 1 .")
    mean_out = [None] * 4 + [Fraction(v) for v in ("100", "102", "102", "102", "102", "102.5",
                                                   "100.5")]
    for column in range(11):
        row = rows[base + column]
        check(row["S"] == s_row[column] and row["full"] == 1,
              f"self-gating table cycle {column}: S {row['S']}, table {s_row[column]}")
        check(row["hold"] == hold[column], f"self-gating table cycle {column}: hold")
        got = row["line"][0]
        if entry1[column][0] is None:
            check(got[0] is None, f"self-gating table cycle {column}: entry 1 {got}")
        else:
            check(got == entry1[column], f"self-gating table cycle {column}: entry 1 {got}")
        if s2[column][0] is not None:
            check(row["s2"] == s2[column], f"self-gating table cycle {column}: s2 {row['s2']}")
        out = row["out"]
        if out_data[column] is not None:
            check(out["out_valid"] == 1 and out["out_data"] == out_data[column]
                  and out["out_admitted"] == out_admitted[column],
                  f"self-gating table cycle {column}: outputs {out}")
        if mean_out[column] is not None:
            check(Fraction(out["baseline_value"], 1 << a) == mean_out[column],
                  f"self-gating table cycle {column}: baseline_value {out['baseline_value']}")
    gated = [row["events"]["withdraw"]["pin_cycle"] - base for row in rows
             if row["events"]["withdraw"]]
    check(gated == [2], f"self-gating table: withdraws at samples {gated}")
    compare(params, pins.lines, "self-gating table")


def check_fill_tables(params):
    """N = 0, G = 0, H = 0 (samples 10, 20, 25, gap, 30) and the 2^N-th admission at N = 2
    (samples 4 .. 24), both from reset, T = 2^D - 1."""
    if params.data_max < 30:
        return
    a = params.avg_log2_max
    one = 1 << a
    pins = Pins(params, avg_log2=0)
    pins.start()
    base = pins.now
    pins.samples([10, 20, 25, None, 30])
    pins.idle(4)
    rows = snapshots(params, pins.lines)
    want = {
        "full": "0 0 0 1 1 1 1 1",
        "out_valid": "0 0 0 1 1 1 0 1",
        "out_data": "0 0 0 10 10 5 5 5",
        "restored_ok": "0 0 0 0 1 1 0 1",
        "baseline_valid": "0 0 0 0 1 1 1 1",
        "baseline_value": "0 0 0 0 10 20 25 25",
    }
    for column in range(8):
        row = rows[base + column]
        check(row["full"] == table_ints(want["full"])[column], f"N = 0 table cycle {column}: full")
        for name in ("out_valid", "out_data", "restored_ok", "baseline_valid"):
            check(row["out"][name] == table_ints(want[name])[column],
                  f"N = 0 table cycle {column}: {name} {row['out'][name]}")
        check(row["out"]["baseline_value"] == table_ints(want["baseline_value"])[column] * one,
              f"N = 0 table cycle {column}: baseline_value {row['out']['baseline_value']}")
    compare(params, pins.lines, "N = 0 table")

    pins = Pins(params, avg_log2=2)
    pins.start()
    base = pins.now
    pins.samples([4, 8, 12, 16, 20, 24])
    pins.idle(4)
    rows = snapshots(params, pins.lines)
    k_row = table_ints(". . 0 1 2 3 4 5 .")
    s_row = table_ints("0 0 0 4 12 24 40 56 72")
    out_data = table_ints("0 0 0 4 8 12 16 10 10")
    restored = table_ints("0 0 0 0 0 0 0 1 1")
    value = table_ints("0 0 0 0 1 3 6 10 14")
    for column in range(9):
        row = rows[base + column]
        if k_row[column] is not None:
            check(row["K"] == k_row[column], f"2^N-th table cycle {column}: K {row['K']}")
        check(row["S"] == s_row[column], f"2^N-th table cycle {column}: S {row['S']}")
        out = row["out"]
        check(out["out_data"] == out_data[column] and out["restored_ok"] == restored[column]
              and out["baseline_valid"] == restored[column]
              and out["baseline_value"] == value[column] * one,
              f"2^N-th table cycle {column}: outputs {out}")
    compare(params, pins.lines, "2^N-th admission table")


def check_flush_table(params):
    """Flush in cycle t with sample d, G = 1 before, window full: the samples of cycles
    t - 2 .. t dropped, baseline_valid until t + 2, the first new output in t + 4 + G'."""
    for new_guard in (0, 2):
        pins = Pins(params, avg_log2=1, pre_guard=1)
        pins.start()
        pins.samples([3, 4, 5, 6, 7, 8])
        t = pins.now + 3
        pins.samples([9, 10, 11])         # a, b, c: pins t - 3 .. t - 1
        pins.static["pre_guard"] = new_guard
        pins.cycle(flush=1, in_valid=1, in_data=12)
        pins.samples([13, 14, 15])
        pins.idle(8)
        outputs, _, record = compare(params, pins.lines, f"flush table G' {new_guard}")
        fates = {sample["cycle"]: sample.get("fate") for sample in record["samples"]}
        check(fates.get(t - 3) == "out" and all(fates.get(c) == "dropped"
                                                for c in (t - 2, t - 1)),
              f"flush table: fates {fates}")
        check(t in record["discarded"], "flush table: the flush clock's sample is discarded")
        valid = [outputs[c]["out_valid"] for c in range(t + 1, t + 5 + new_guard)]
        check(valid == [1] + [0] * (2 + new_guard) + [1],
              f"flush table G' {new_guard}: out_valid t+1 .. {valid}")
        check(outputs[t + 2]["baseline_valid"] == 1 and outputs[t + 3]["baseline_valid"] == 0
              and outputs[t + 3]["baseline_value"] == 0,
              "flush table: baseline_valid through t + 2, 0 from t + 3")
        check(outputs[t + 4 + new_guard]["restored_ok"] == 0
              and outputs[t + 4 + new_guard]["out_data"] == 13,
              "flush table: the first new sample leaves unrestored")


def check_reset_table(params):
    """Reset release: capture of the pins of r+1 (clamped here), config_error from r+3, the
    sample of r+1 out in r+4+G unrestored; a flush at r+1 makes one capture and drops that
    sample; a reset mid-stream clears every output at once."""
    for guard in (0, 1, 3):
        pins = Pins(params, avg_log2=params.avg_log2_max + 1, pre_guard=guard)
        pins.start()
        r1 = pins.now
        pins.samples([7, 8, 9])
        pins.idle(8)
        outputs, _, record = compare(params, pins.lines, f"reset table G {guard}")
        g = min(guard, params.pre_guard_max)
        check(all(outputs[c]["config_error"] == 0 for c in range(r1 + 2))
              and outputs[r1 + 2]["config_error"] == 1, "reset table: config_error from r+3")
        first = [c for c in range(len(outputs)) if outputs[c]["out_valid"]][0]
        check(first == r1 + 3 + g and outputs[first]["out_data"] == 7
              and outputs[first]["restored_ok"] == 0, f"reset table: first output {first}")
        check(len(record["segments"]) == 1, "reset table: one capture")
    pins = Pins(params, avg_log2=1)
    pins.start()
    pins.cycle(flush=1, in_valid=1, in_data=5)
    pins.samples([6, 7])
    pins.idle(6)
    outputs, _, record = compare(params, pins.lines, "reset table, flush at r+1")
    check(len(record["segments"]) == 1 and len(record["discarded"]) == 1,
          "reset table: a flush at r+1 is the same capture")
    check([outputs[c]["out_data"] for c in range(len(outputs)) if outputs[c]["out_valid"]]
          == [6, 7], "reset table: the flush clock's sample is not output")
    # Reset mid-stream.
    pins = Pins(params, avg_log2=0, gate_threshold=0)
    pins.start()
    pins.samples([params.data_max, params.data_min, 1, 2, 3])
    pins.cycle(rst_n=0, in_valid=1, in_data=4)
    pins.idle(6)
    outputs, _, _ = compare(params, pins.lines, "reset mid-stream")
    low = [c for c, line in enumerate(pins.lines) if not line["rst_n"]][-1]
    check(all(value == 0 for value in outputs[low].values()), "reset clears every output")
    # A reset pulse inside cycle r-1, between two edges, with the window full and a hold
    # running: every output 0 from that cycle to r+1, the pins of r+1 captured and the first.
    for guard in (0, 2):
        pins = Pins(params, avg_log2=1, gate_hold=5, pre_guard=guard)
        pins.start()
        pins.samples([3, 4, 5, 6, 7, 8], trig=(4,))
        low = pins.now
        pins.cycle(rst_n=0, rst_n_pulse=1, in_valid=1, in_data=9)
        pins.cycle(in_valid=1, in_data=9)
        r1 = pins.now
        pins.samples([7, 8, 9])
        pins.idle(8)
        outputs, _, record = compare(params, pins.lines, f"reset pulse G {guard}")
        g = min(guard, params.pre_guard_max)
        first = [c for c in range(low, len(outputs)) if outputs[c]["out_valid"]][0]
        check(not any(any(outputs[c].values()) for c in range(low, r1 + 1))
              and first == r1 + 3 + g and outputs[first]["out_data"] == 7
              and outputs[first]["restored_ok"] == 0 and len(record["segments"]) == 2,
              f"reset table: a reset pulse, first output after it in {first}")


def check_status_table(params):
    """status_clear on the pins in cycle t clears at edge t+2; a saturation landing at edge t+2
    wins; a clamp of a capture in cycle t with a clear in t is kept."""
    a_max = params.data_max
    for offset in (-1, 0, 1, 2):
        pins = Pins(params, avg_log2=0)
        pins.start()
        pins.samples([params.data_min, params.data_min])
        pins.idle(4)
        sat_pins = pins.now
        pins.samples([a_max])            # restored against data_min: saturates high
        clear_at = sat_pins + 3 - 2 + offset
        while pins.now < clear_at + 6:
            pins.cycle(status_clear=int(pins.now == clear_at))
        outputs, _, _ = compare(params, pins.lines, f"status table offset {offset}")
        out_cycle = sat_pins + 3
        check(outputs[out_cycle]["out_sat"] == 1, "status table: the sample saturates")
        after = outputs[clear_at + 3]["sat_sticky"]
        check(after == int(offset <= 0), f"status table offset {offset}: sat_sticky {after}")
        if offset == 0:
            check(all(outputs[c]["sat_sticky"] for c in range(out_cycle, clear_at + 5)),
                  "status table: the set landing at the clearing edge wins")
        if offset > 0:
            check(outputs[clear_at + 2]["sat_sticky"] == 0, "status table: cleared at t+2")
    pins = Pins(params, pre_guard=params.pre_guard_max + 1)
    pins.start(status_clear=0)
    pins.idle(4)
    pins.cycle(flush=1, status_clear=1)
    pins.idle(6)
    outputs, _, _ = compare(params, pins.lines, "status table, clamp with a clear")
    check(outputs[-1]["config_error"] == 1, "status table: the clamp with a clear is kept")


# ---------------------------------------------------------------------------------------------
# The shut limit.


def check_restart_events(events, label):
    """Every restart is at a valid s1 slot, and the next s1 slot is admitted unless it is empty
    or has a trigger (the window is empty and the hold cleared). Returns the restarts' pins
    cycles."""
    restarts = []
    for clock, event in enumerate(events):
        if not event["shut_restart"]:
            continue
        if not check(event["entered"] is not None, f"{label}: a restart at an empty slot"):
            continue
        restarts.append(event["entered"][0])
        if clock + 1 < len(events):
            after = events[clock + 1]
            trig = after["withdraw"] is not None and after["withdraw"]["trig"]
            if after["entered"] is not None and not trig:
                check(after["entered"][1] == 1 and not after["self_gate"],
                      f"{label}: the slot after the restart of pins cycle "
                      f"{event['entered'][0]} is not admitted")
    return restarts


def shut_play(params, lines, label):
    """Compare a run with the reading; the restarts of the model and of the reading agree.
    Returns (outputs, events, record, restart pins cycles, admit mark entering by pins cycle)."""
    outputs, events, record = compare(params, lines, label)
    restarts = check_restart_events(events, label)
    check(restarts == record["restarts"],
          f"{label}: restarts at pins cycles {restarts}, the reading {record['restarts']}")
    entered = {event["entered"][0]: event["entered"][1] for event in events if event["entered"]}
    return outputs, events, record, restarts, entered


def shut_pins(params, avg_log2, threshold, hold, guard):
    """A reset and a window full of zeros (b = 0), settled: the next sample meets a full
    window."""
    pins = Pins(params, avg_log2=avg_log2, gate_threshold=threshold, gate_hold=hold,
                pre_guard=guard)
    pins.start()
    pins.samples([0] * ((1 << avg_log2) + min(guard, params.pre_guard_max) + 4))
    return pins


def check_shut_table(params, limit=None):
    """The shut counter table row by row on the gate unit (alone at its own `limit` when given;
    T = 0, b = 0, H = 2): flush and reset clear; an admission clears; a self-gating sample
    without a trigger outside a trigger's hold counts, held or not; the SHUT_LIMIT-th restarts,
    loads no hold and clears the hold counter; a trigger with and without a sample (exceeding or
    not), a self-gating or held sample in a trigger's hold, a held sample within T and an empty
    slot leave the count; the trigger-hold counter."""
    p = params
    gate = om.Gate(p, shut_limit=limit)
    limit = gate.shut_limit
    if p.hold_max < 2:
        raise ValueError(f"{p}: the shut table runs with H = 2")
    hold = 2
    working = om.Working(n=0, t=0, h=hold, g=0)
    exceed = 1                 # abs(1 - 0) > T = 0: self-gates against b = 0
    # (valid, trig, x, flush) and the expected (shut, restart, hold, trig_hold) after it.
    rows = []

    def row(valid, trig, x, flush, shut, restart, hold_after, trig_hold_after, what):
        rows.append(((valid, trig, x, flush), (shut, restart, hold_after, trig_hold_after), what))

    def pause(count):
        """Slots that leave a count of `count`, from hold H and trigger hold 0 to both 0."""
        row(1, 0, 0, 0, count, 0, 1, 0, "held within T: holds")
        row(0, 0, 0, 0, count, 0, 0, 0, "empty: holds")
        row(0, 1, 0, 0, count, 0, hold, hold, "trigger without a sample: holds")
        row(1, 0, exceed, 0, count, 0, hold, 1, "self-gated in a trigger's hold: holds")
        row(1, 1, 0, 0, count, 0, hold, hold, "trigger with a held sample: holds")
        row(1, 1, exceed, 0, count, 0, hold, hold, "trigger with an exceeding sample: holds")
        row(0, 0, 0, 0, count, 0, 1, 1, "empty in a trigger's hold: holds")
        row(1, 0, 0, 0, count, 0, 0, 0, "held in a trigger's hold: holds")

    row(1, 0, exceed, 0, 1, 0, hold, 0, "self-gated: + 1")
    row(1, 0, 0, 0, 1, 0, 1, 0, "held within T: holds")
    row(0, 0, 0, 0, 1, 0, 0, 0, "empty: holds")
    row(1, 0, 0, 0, 0, 0, 0, 0, "admitted: 0")
    row(0, 1, 0, 0, 0, 0, hold, hold, "trigger without a sample at 0: holds")
    row(1, 0, exceed, 0, 0, 0, hold, 1, "self-gated in a trigger's hold: holds")
    row(1, 0, 0, 0, 0, 0, 1, 0, "held in a trigger's hold: holds")
    row(1, 0, 0, 0, 0, 0, 0, 0, "held after the trigger's hold, within T: holds")
    row(1, 0, exceed, 0, 1, 0, hold, 0, "self-gated: + 1")
    pause(1)
    row(1, 1, exceed, 0, 1, 0, hold, hold, "trigger with an exceeding sample, hold 0: holds")
    row(1, 0, 0, 0, 1, 0, 1, 1, "held in a trigger's hold: holds")
    row(1, 0, 0, 0, 1, 0, 0, 0, "held in a trigger's hold: holds")
    row(1, 0, 0, 0, 0, 0, 0, 0, "admitted: 0")
    # A run to the limit with every pausing slot after its first count.
    for count in range(1, limit):
        row(1, 0, exceed, 0, count, 0, hold, 0, f"self-gated: {count}")
        if count == 1:
            pause(1)
    row(1, 0, exceed, 0, 0, 1, 0, 0, "self-gated at SHUT_LIMIT - 1: restart, no hold")
    row(1, 0, 0, 0, 0, 0, 0, 0, "admitted after the restart")
    # A trigger before every counted sample: the samples between the holds add up.
    for count in range(1, limit + 1):
        row(1, 1, exceed, 0, count - 1, 0, hold, hold, "a trigger's: holds")
        row(1, 0, exceed, 0, count - 1, 0, hold, 1, "self-gated in a trigger's hold: holds")
        row(1, 0, exceed, 0, count - 1, 0, hold, 0, "self-gated in a trigger's hold: holds")
        if count < limit:
            row(1, 0, exceed, 0, count, 0, hold, 0, f"self-gated after the hold: {count}")
        else:
            row(1, 0, exceed, 0, 0, 1, 0, 0, "self-gated after the hold at SHUT_LIMIT - 1: "
                "restart, hold cleared")
    row(1, 0, exceed, 0, 1, 0, hold, 0, "self-gated: + 1")
    row(0, 0, 0, 1, 0, 0, 0, 0, "flush: 0")
    row(1, 0, exceed, 0, 1, 0, hold, 0, "self-gated: + 1")
    row(1, 1, exceed, 0, 1, 0, hold, hold, "trigger: holds, both holds loaded")
    hold_before = 0
    for index, (inputs, want, what) in enumerate(rows):
        valid, trig, x, flush = inputs
        withdraw, admit, self_gate, held, restart = gate.step(valid, trig, x, flush, working, 1,
                                                              0)
        got = (gate.shut, restart, gate.hold, gate.trig_hold)
        check(got == want, f"{p} limit {limit}: shut table row {index} ({what}): shut, restart, "
              f"hold, trigger hold {got}, want {want}")
        want_withdraw = int(bool(not flush and (trig or (valid and x == exceed))))
        want_admit = int(bool(valid and not want_withdraw and not hold_before))
        check(withdraw == want_withdraw and admit == want_admit,
              f"{p} limit {limit}: shut table row {index} ({what}): withdraw {withdraw}, "
              f"admit {admit}")
        hold_before = want[2]
    gate.step(1, 0, exceed, 0, working, 1, 0)
    gate.reset()
    check((gate.shut, gate.hold, gate.trig_hold) == (0, 0, 0), f"{p}: reset clears the counters")


def check_shut_bound(params, avg_log2, threshold, hold, guard, step, dither, trig_first=False):
    """The Bound table on a channel with no trigger, a sample every clock: a step of `step` LSB
    from a window of zeros; the samples of p .. p + SHUT_LIMIT - 1 self-gate, the last
    restarting the window; p + SHUT_LIMIT .. p + SHUT_LIMIT + 2^N - 1 admitted, out
    unrestored; from p + SHUT_LIMIT + 2^N restored (G + 3 clocks later) against the mean of
    samples after the restart, within T. `dither` adds -1, 0, +1 in turn. With `trig_first` the
    first step sample has a trigger, and p is the first sample after its hold."""
    p = params
    a = p.avg_log2_max
    limit = p.shut_limit
    width = 1 << avg_log2
    g = min(guard, p.pre_guard_max)
    label = (f"shut bound {p} N {avg_log2} T {threshold} H {hold} G {guard} step {step}"
             + (" after a trigger" if trig_first else ""))
    pins = shut_pins(p, avg_log2, threshold, hold, guard)
    first = pins.now
    start = first + (min(hold, p.hold_max) + 1 if trig_first else 0)
    length = (start - first) + limit + 3 * width + 12
    values = [step + (((offset * 7) % 3) - 1 if dither else 0) for offset in range(length)]
    pins.samples(values, trig=[0] if trig_first else [])
    pins.idle(g + 4)
    outputs, _, _, restarts, entered = shut_play(p, pins.lines, label)
    x_of = {first + offset: value for offset, value in enumerate(values)}
    fill = start + limit
    restored = fill + width
    check(restarts == [start + limit - 1], f"{label}: restarts {restarts}, want "
          f"[{start + limit - 1}]")
    check(all(entered[u] == 0 for u in range(start, fill)), f"{label}: a sample of p .. p + "
          "SHUT_LIMIT - 1 taken")
    check(all(entered[u] == 1 for u in range(fill, first + length)),
          f"{label}: a sample after the restart refused")
    for u in range(first, first + length):
        out = outputs[u + g + 3]
        if not check(out["out_valid"] == 1, f"{label}: sample {u} not output in {u + g + 3}"):
            break
        if u < start + limit - 1 - g:
            want_restored = 1
        elif u < restored:
            want_restored = 0
        else:
            want_restored = 1
        ok = out["restored_ok"] == want_restored
        if u >= fill:
            ok = ok and out["out_admitted"] == 1
        if u >= restored:
            window = sum(x_of[v] for v in range(u - width, u))
            ok = ok and out["baseline_value"] == window << (a - avg_log2) \
                and abs(out["out_data"]) <= threshold
        if not check(ok, f"{label}: output of sample {u} (p + {u - start}): {out}"):
            break




def shut_expect(limit, width, hold, guard, p0, pre, triggers, end):
    """The Bound with triggers from the pins alone, for samples every clock from pins cycle p0
    to end - 1, all of them more than T from the old b until the restart and within T of the
    new one after it, `pre` counted samples before p0 and no admission since: the counted
    samples are those neither a trigger's nor in t + 1 .. t + H of a trigger t; the
    SHUT_LIMIT-th restarts the window; the fill is the first 2^N samples after it outside every
    span t - G .. t + H. Returns (restart or None, fill list, in_span)."""
    triggers = sorted(triggers)
    trigger_set = set(triggers)

    def first_from(cycle):
        index = bisect.bisect_left(triggers, cycle)
        return triggers[index] if index < len(triggers) else None

    def in_trigger_hold(u):
        t = first_from(u - hold)
        return t is not None and t < u

    def in_span(u):
        t = first_from(u - hold)
        return t is not None and t <= u + guard

    count = pre
    restart = None
    fill = []
    for u in range(p0, end):
        if restart is None:
            if u not in trigger_set and not in_trigger_hold(u):
                count += 1
                if count == limit:
                    restart = u
        elif not in_span(u):
            fill.append(u)
            if len(fill) == width:
                break
    return restart, fill, in_span


def check_shut_triggers(params, avg_log2, threshold, hold, guard, step, triggers, length,
                        pulse=0, decay=1, pre=0, what=""):
    """The Bound with triggers, from a window of zeros (b = 0): `pre` single exceeding samples,
    each followed by its hold of zeros (held, within T: the counter is `pre` at p, no admission),
    then from p a step of `step` LSB dithered by -1, 0, +1, a sample every clock for `length`
    clocks, with in_trig at p + each of `triggers` and on each a pulse of `pulse` LSB decaying by
    e every `decay` clocks, confined to the trigger's own sample and its hold (clamped to the
    sample range). From the pins alone (shut_expect): the restart at the SHUT_LIMIT-th counted
    sample, the fill outside the spans t - G .. t + H. The outputs: before the restart's line
    restored against the old b and nothing admitted; from it unrestored until the fill, with
    exactly the fill admitted; after the fill every sample restored (no second restart), those
    outside the spans within T (and admitted, without pulses). Returns (restart, fill)."""
    p = params
    limit = p.shut_limit
    width = 1 << avg_log2
    h = min(hold, p.hold_max)
    g = min(guard, p.pre_guard_max)
    if pre and (h == 0 or pre >= limit):
        raise ValueError("pre-counted samples need a hold and fewer than SHUT_LIMIT")
    label = (f"shut with triggers {p} N {avg_log2} T {threshold} H {hold} G {guard} step {step}"
             f" pulse {pulse} pre {pre} {what}")
    pins = shut_pins(p, avg_log2, threshold, hold, guard)
    first = pins.now
    values = []
    for _ in range(pre):
        values += [step] + [0] * h
    p0 = first + len(values)
    trigger_cycles = sorted({p0 + offset for offset in triggers if 0 <= offset < length})
    sign = 1 if step > 0 else -1
    extra = [0.0] * length
    for t in trigger_cycles:
        for k in range(h + 1):
            if t - p0 + k < length:
                extra[t - p0 + k] += pulse * math.exp(-k / decay)
    for offset in range(length):
        x = step + ((offset * 7) % 3) - 1 + sign * round(extra[offset])
        values.append(min(max(x, p.data_min), p.data_max))
    pins.samples(values, trig=[t - first for t in trigger_cycles])
    pins.idle(g + 4)
    end = first + len(values)
    restart, fill, in_span = shut_expect(limit, width, h, g, p0, pre, trigger_cycles, end)
    outputs, _, _, restarts, _ = shut_play(p, pins.lines, label)
    check(restarts == ([restart] if restart is not None else []),
          f"{label}: restarts {restarts}, want {restart}")
    complete = len(fill) == width
    last_fill = fill[-1] if complete else None
    fill_set = set(fill)
    after = 0
    for u in range(first, end):
        out = outputs[u + g + 3]
        ok = out["out_valid"] == 1
        if restart is None or u < restart - g:
            ok = ok and out["restored_ok"] == 1 and out["out_admitted"] == 0
            stage = "before the restart"
        elif last_fill is None or u <= last_fill:
            ok = ok and out["restored_ok"] == 0 and out["out_admitted"] == int(u in fill_set)
            stage = "the fill"
        else:
            ok = ok and out["restored_ok"] == 1
            stage = "after the fill"
            if not in_span(u):
                after += 1
                ok = ok and abs(out["out_data"]) <= threshold
                if not pulse:
                    ok = ok and out["out_admitted"] == 1
        if not check(ok, f"{label}: output of sample {u} (p + {u - p0}, {stage}): {out}"):
            break
    if restart is not None and complete:
        check(after > 0, f"{label}: no sample outside the spans after the fill")
    return restart, fill


def check_shut_train(params, avg_log2, threshold, hold, guard, step, period, offset, pulse=0,
                     decay=1):
    """A trigger every `period` clocks from p + `offset` after a step (check_shut_triggers): the
    count between the holds, period - H - 1 samples a period, adds up to the restart (none when
    period <= H + 1: every sample is a trigger's or in its hold); the fill, when period >
    G + H + 1 leaves samples outside the spans; the run ends a while after the fill, or with a
    trigger's hold. Returns (restart, fill complete)."""
    p = params
    limit = p.shut_limit
    width = 1 << avg_log2
    h = min(hold, p.hold_max)
    g = min(guard, p.pre_guard_max)
    per_period = max(period - h - 1, 0)
    cap = offset + (limit // max(per_period, 1) + width + 3) * period + limit + 4 * width + g + 40
    triggers = list(range(offset, cap, period))
    restart, fill, _ = shut_expect(limit, width, h, g, 0, 0, triggers, cap)
    # Without a restart or a fill the run ends with the last trigger's hold, so that no tail
    # after the train counts or fills.
    if restart is None:
        length = triggers[bisect.bisect_left(triggers, 2 * limit)] + h + 1
    elif len(fill) < width:
        length = triggers[bisect.bisect_left(triggers, restart + 2 * period)] + h + 1
    else:
        length = fill[-1] + min(period, 4 * width + 40) + g + h + 12
    what = f"a trigger every {period} clocks from p + {offset}"
    restart, fill = check_shut_triggers(p, avg_log2, threshold, hold, guard, step,
                                        [t for t in triggers if t < length], length, pulse,
                                        decay, what=what)
    want_restart = per_period > 0
    want_fill = period > g + h + 1
    check((restart is not None) == want_restart and (len(fill) == width) == want_fill,
          f"shut {p} {what} (H {h}, G {g}): restart {restart}, fill {len(fill)}")
    return restart, len(fill) == width


def check_shut_trains(params, avg_log2, threshold, hold, guard, step, pulse, decay,
                      periods=None):
    """Trigger trains after a step, with and without a pulse on each trigger, at periods from
    H + 1 to SHUT_LIMIT + H (or the `periods` given): H + 1 (never restarts), H + 2 (one counted
    a period), G + H + 1 (restarts; the spans leave nothing to fill), G + H + 2, one between and
    SHUT_LIMIT + H (SHUT_LIMIT - 1 counted a period); from the step's first sample and from
    later (fewer than SHUT_LIMIT samples before the first trigger). Returns the runs."""
    p = params
    limit = p.shut_limit
    h = min(hold, p.hold_max)
    g = min(guard, p.pre_guard_max)
    if periods is None:
        periods = sorted({h + 1, h + 2, g + h + 1, g + h + 2, (g + 2 * h + limit + 2) // 2,
                          limit + h})
    runs = 0
    for period in periods:
        for amplitude in (0, pulse):
            for offset in sorted({0, min(1 + period // 3, limit - 1)}):
                check_shut_train(p, avg_log2, threshold, hold, guard, step, period, offset,
                                 amplitude, decay)
                runs += 1
    return runs


def check_shut_bound_triggers(params, avg_log2, threshold, hold, guard, step, pulse, decay,
                              seed):
    """The Bound with triggers at irregular trigger spacings (from one clock, a retrigger inside
    a hold, to beyond SHUT_LIMIT + H), with and without pulses, with the counter 0 and not 0 at
    p (1 and SHUT_LIMIT - 1 or 40 counted before it: the restart comes sooner)."""
    p = params
    limit = p.shut_limit
    width = 1 << avg_log2
    h = min(hold, p.hold_max)
    g = min(guard, p.pre_guard_max)
    rng = np.random.default_rng(seed)
    runs = 0
    for pre in sorted({0, 1, min(limit - 1, 40)} if h else {0}):
        for amplitude in (0, pulse):
            spacings = [1, max(h, 1), h + 1, h + 2, g + h + 2, 2 * h + 5, limit + h,
                        limit + h + 1]
            triggers = []
            t = int(rng.integers(0, h + 3))
            cap = 20 * (limit + g + h + width) + 200
            while t < cap:
                triggers.append(t)
                t += int(rng.choice(spacings))
            restart, fill, _ = shut_expect(limit, width, h, g, 0, pre, triggers, cap)
            if restart is None or len(fill) < width:
                raise ValueError(f"{p}: trigger list without a restart and a fill")
            length = fill[-1] + 4 * width + g + h + 40
            check_shut_triggers(p, avg_log2, threshold, hold, guard, step,
                                [t for t in triggers if t < length], length, amplitude, decay,
                                pre, what="at irregular triggers")
            runs += 1
    return runs


def check_shut_counter(params):
    """The counter's rules through the block, each against the reading: SHUT_LIMIT - 1
    self-gating samples (with held samples within T between them, not counted) do not restart
    and SHUT_LIMIT do; a trigger (with and without a sample) holds the count and its hold is not
    counted; an admission clears it; gaps hold it; samples inside a trigger's hold of
    H = HOLD_MAX are not counted; a train of retriggered holds never restarts, a train with one
    sample between its holds does; a flush and a reset in the middle of a count clear it."""
    p = params
    limit = p.shut_limit
    big = 5                    # T = 4, b = 0: self-gates
    for guard in (0, 2, p.pre_guard_max):
        g = min(guard, p.pre_guard_max)
        # SHUT_LIMIT - 1 and SHUT_LIMIT self-gating samples, each followed by 0 .. H held zeros.
        for h in sorted({0, 1, min(5, p.hold_max), p.hold_max}):
            for total in (limit - 1, limit):
                pins = shut_pins(p, 1, 4, h, guard)
                first = pins.now
                values = []
                bigs = []
                for index in range(total):
                    bigs.append(first + len(values))
                    values += [big] + [0] * (index % (h + 1))
                pins.samples(values + [0] * (h + 8))
                pins.idle(g + 4)
                label = f"shut {p} G {guard} H {h}: {total} self-gated, held zeros between"
                _, events, _, restarts, entered = shut_play(p, pins.lines, label)
                if total == limit:
                    want, taken = [bigs[-1]], bigs[-1] + 1
                else:
                    want, taken = [], bigs[-1] + h + 1
                check(restarts == want, f"{label}: restarts {restarts}, want {want}")
                check(entered[taken] == 1 and not any(entered[u] for u in range(first, taken)),
                      f"{label}: the first sample taken is not pins cycle {taken}")
                counts = [event["shut"] for event in events if event["entered"]
                          and event["entered"][0] in bigs]
                check(counts == [index % limit for index in range(1, total + 1)],
                      f"{label}: the count at each self-gating sample {counts}")
        # A trigger holds the count: with a sample and in a gap, inside a count; its hold is
        # not counted.
        for hold in sorted({0, min(3, p.hold_max), p.hold_max}):
            for in_gap in (False, True):
                pins = shut_pins(p, 1, 4, hold, guard)
                first = pins.now
                k = limit // 2
                values = [big] * k + ([None] if in_gap else []) + [big] * (2 * limit + hold)
                pins.samples(values, trig=[k])
                pins.idle(g + 4)
                label = (f"shut {p} G {guard} H {hold}: a trigger "
                         + ("in a gap" if in_gap else "with a sample"))
                _, events, _, restarts, _ = shut_play(p, pins.lines, label)
                trigger = first + k
                want = [trigger + hold + limit - k]
                check(restarts == want, f"{label}: restarts {restarts}, want {want}")
                at = [event["shut"] for event in events if event["withdraw"]
                      and event["withdraw"]["pin_cycle"] == trigger]
                check(at == [k], f"{label}: the count after the trigger {at}, want [{k}]")
        # An admission clears (H = 0: a zero between the exceeding samples is taken).
        pins = shut_pins(p, 1, 4, 0, guard)
        first = pins.now
        k = limit - 2
        pins.samples([big] * k + [0] + [big] * (limit + 4))
        pins.idle(g + 4)
        label = f"shut {p} G {guard}: an admission clears"
        _, _, _, restarts, entered = shut_play(p, pins.lines, label)
        check(entered[first + k] == 1 and restarts == [first + k + limit],
              f"{label}: restarts {restarts}, want [{first + k + limit}]")
        # Gaps hold: the restart at the SHUT_LIMIT-th self-gating sample, whatever the gaps (one
        # of them 3 SHUT_LIMIT clocks long, a run of gaps alone never restarting).
        pins = shut_pins(p, 1, 4, 2, guard)
        values = []
        for index in range(limit + 4):
            values.append(big)
            if index % 3 == 1:
                values += [None] * (index % 4)
            if index == limit // 2:
                values += [None] * (3 * limit)
        first = pins.now
        pins.samples(values)
        pins.idle(g + 4)
        label = f"shut {p} G {guard}: gaps hold"
        _, _, _, restarts, _ = shut_play(p, pins.lines, label)
        valid_cycles = [first + offset for offset, value in enumerate(values) if value is not None]
        check(restarts == [valid_cycles[limit - 1]],
              f"{label}: restarts {restarts}, want [{valid_cycles[limit - 1]}]")
        # Self-gating samples inside a trigger's hold of HOLD_MAX are not counted: the step's
        # first sample has a trigger, the count starts after its hold.
        pins = shut_pins(p, 1, 4, p.hold_max, guard)
        first = pins.now
        pins.samples([big] * (p.hold_max + limit + 8), trig=[0])
        pins.idle(g + 4)
        label = f"shut {p} G {guard}: a trigger's hold of HOLD_MAX not counted"
        _, _, _, restarts, _ = shut_play(p, pins.lines, label)
        want = [first + p.hold_max + limit]
        check(restarts == want, f"{label}: restarts {restarts}, want {want}")
        # A train of retriggered holds of HOLD_MAX over exceeding samples, 3 SHUT_LIMIT long,
        # never restarts; the count starts after the last hold. The same over quiet samples
        # (held, in the trigger's hold) never restarts and admits after the hold. A train with
        # one sample between the holds restarts at the SHUT_LIMIT-th such sample.
        for level in (big, 0):
            pins = shut_pins(p, 1, 4, p.hold_max, guard)
            first = pins.now
            triggers = list(range(0, 3 * limit, p.hold_max))
            length = triggers[-1] + p.hold_max + limit + 8
            pins.samples([level] * length, trig=triggers)
            pins.idle(g + 4)
            label = f"shut {p} G {guard}: a train of triggers over level {level}"
            _, _, _, restarts, entered = shut_play(p, pins.lines, label)
            last_trigger = first + triggers[-1]
            want = [last_trigger + p.hold_max + limit] if level else []
            check(restarts == want, f"{label}: restarts {restarts}, want {want}")
            if not level:
                check(entered[last_trigger + p.hold_max + 1] == 1,
                      f"{label}: the sample after the last hold refused")
        period = p.hold_max + 2
        pins = shut_pins(p, 1, 4, p.hold_max, guard)
        first = pins.now
        triggers = list(range(0, (limit + 2) * period, period))
        pins.samples([big] * ((limit + 2) * period), trig=triggers)
        pins.idle(g + 4)
        label = f"shut {p} G {guard}: a train of triggers {period} clocks apart"
        _, _, _, restarts, _ = shut_play(p, pins.lines, label)
        want = [first + (limit - 1) * period + p.hold_max + 1]
        check(restarts == want, f"{label}: restarts {restarts}, want {want}")
        # A flush and a reset in the middle of a count clear it: after either, the window
        # fills again with zeros and a new run restarts only at its own SHUT_LIMIT-th sample.
        for how in ("flush", "reset"):
            pins = shut_pins(p, 1, 4, 2, guard)
            pins.samples([big] * (limit - 2))
            if how == "flush":
                pins.cycle(flush=1)
            else:
                pins.start()
            pins.samples([0] * (2 + g + 4))
            second = pins.now
            pins.samples([big] * (limit + 4))
            pins.idle(g + 4)
            label = f"shut {p} G {guard}: a {how} in a count"
            _, events, _, restarts, _ = shut_play(p, pins.lines, label)
            want = [second + limit - 1]
            check(restarts == want, f"{label}: restarts {restarts}, want {want}")
            if how == "flush":
                # Seen in the model's counter only: after a capture the first valid slot is
                # taken or has a trigger, so a count kept over a flush would not show at a pin.
                clock = [c for c, event in enumerate(events) if event["discarded"] is not None]
                check(len(clock) == 1 and events[clock[0] - 1]["shut"] == limit - 2
                      and events[clock[0]]["shut"] == 0,
                      f"{label}: shut counter before and at the flush clock")


def check_shut_single(params):
    """A single exceeding sample counts one, whatever its hold: followed by its hold of H held
    zeros (within T, not counted) and one zero taken, it never restarts, however often; spaced
    H + 1 apart (each the first sample after the last one's hold, nothing taken between), the
    SHUT_LIMIT-th restarts. With H at HOLD_MAX and SHUT_LIMIT below it too."""
    p = params
    big = 5
    for guard in (0, 1, p.pre_guard_max):
        g = min(guard, p.pre_guard_max)
        for hold in sorted({1, p.hold_max}):
            pins = shut_pins(p, 1, 4, hold, guard)
            first = pins.now
            repeats = p.shut_limit + 3
            values = ([big] + [0] * (hold + 1)) * repeats
            pins.samples(values + [0] * 4)
            pins.idle(g + 4)
            label = f"shut {p} G {guard} H {hold}: single exceeding samples, each with a taken one"
            _, events, _, restarts, entered = shut_play(p, pins.lines, label)
            check(restarts == [], f"{label}: restarts {restarts}")
            taken = [first + offset for offset in range(len(values)) if entered[first + offset]]
            want = [first + index * (hold + 2) + hold + 1 for index in range(repeats)]
            check(taken == want, f"{label}: samples taken {taken[:4]}, want {want[:4]}")
            counts = {event["entered"][0]: event["shut"] for event in events if event["entered"]}
            check(all(counts[first + index * (hold + 2)] == 1 for index in range(repeats)),
                  f"{label}: an exceeding sample does not count one")
            pins = shut_pins(p, 1, 4, hold, guard)
            first = pins.now
            pins.samples(([big] + [0] * hold) * (p.shut_limit + 1) + [0] * (hold + 4))
            pins.idle(g + 4)
            label = f"shut {p} G {guard} H {hold}: single exceeding samples {hold + 1} apart"
            _, _, _, restarts, entered = shut_play(p, pins.lines, label)
            restart = first + (p.shut_limit - 1) * (hold + 1)
            check(restarts == [restart], f"{label}: restarts {restarts}, want [{restart}]")
            check(not any(entered[u] for u in range(first, restart + 1)),
                  f"{label}: a sample taken before the restart")


def check_shut_decision_slot(params):
    """The s2 slot of the restart clock is never admitted. At SHUT_LIMIT = G + 1 with the counted
    samples exactly the G + 1 slots after an admitted sample, that sample is the s2 slot: it
    entered the line with its admit mark and the first counted (self-gating) sample withdraws it.
    With G below PRE_GUARD_MAX, and with held samples within T, a trigger and its hold or gaps
    between the admission and the counted samples, the slot came after the admission. The model
    raises if an admitted s2 slot meets a restart; here also the pins say so."""
    p = params
    limit = p.shut_limit
    big = 5
    if limit != p.pre_guard_max + 1:
        raise ValueError(f"{p}: SHUT_LIMIT is not PRE_GUARD_MAX + 1")
    inserts = {"none": [], "held": [0, 0], "trigger": ["trig", 0, 0, big], "gaps": [None] * 3}
    for guard in sorted({0, 1, p.pre_guard_max}):
        g = min(guard, p.pre_guard_max)
        for hold in sorted({0, 2, p.hold_max}):
            for name, insert in inserts.items():
                if name in ("held", "trigger") and hold < 2:
                    continue
                pins = shut_pins(p, 1, 4, hold, guard)
                first = pins.now
                values = [0, big]
                trig = []
                for item in insert:
                    if item == "trig":
                        trig.append(len(values))
                        values.append(big)
                    else:
                        values.append(item)
                values += [big] * (limit + hold + 4)
                pins.samples(values, trig=trig)
                pins.idle(g + 4)
                label = (f"shut {p} G {guard} H {hold}: the decision slot of a restart, "
                         f"{name} between")
                outputs, _, _, restarts, entered = shut_play(p, pins.lines, label)
                counted = [first + 1]
                trig_end = None
                for offset in range(2, len(values)):
                    u = first + offset
                    if values[offset] is None:
                        continue
                    if offset in trig:
                        trig_end = u + min(hold, p.hold_max)
                        continue
                    if values[offset] == big and (trig_end is None or u > trig_end):
                        counted.append(u)
                restart = counted[limit - 1]
                check(restarts == [restart], f"{label}: restarts {restarts}, want [{restart}]")
                slot = restart - g - 1
                out = outputs[slot + g + 3]
                check(entered[first] == 1 and (slot < first or out["out_valid"] == 0
                                               or out["out_admitted"] == 0),
                      f"{label}: the slot of pins cycle {slot} decided in the restart clock")


# ---------------------------------------------------------------------------------------------
# Random sessions.


def random_session(params, rng, cycles):
    p = params
    pins = Pins(p)
    widths = om.pin_widths(p)

    def draw_settings():
        values = {
            "avg_log2": int(rng.integers(0, p.avg_log2_max + 1)),
            "gate_threshold": int(rng.choice([0, 1, 3, min(20, p.threshold_max), p.threshold_max,
                                              int(rng.integers(0, p.threshold_max + 1))])),
            "gate_hold": int(rng.choice([0, 1, 3, p.hold_max,
                                         int(rng.integers(0, min(p.hold_max, 40) + 1))])),
            "pre_guard": int(rng.integers(0, p.pre_guard_max + 1)),
        }
        if rng.random() < 0.2:
            name = str(rng.choice(["avg_log2", "gate_hold", "pre_guard"]))
            values[name] = int(rng.integers(0, 1 << widths[name]))
        if values["avg_log2"] > 4 and rng.random() < 0.7:
            values["avg_log2"] = int(rng.integers(0, 5))
        return values

    pins.start(**draw_settings())
    level = int(rng.integers(p.data_min // 2, p.data_max // 2))
    valid = 0.9
    trig_rate = 0.02
    while pins.now < cycles:
        choice = rng.random()
        if choice < 0.01:
            for _ in range(int(rng.integers(1, 4))):
                pins.cycle(rst_n=0, in_valid=int(rng.random() < 0.5))
            pins.static.update(draw_settings())
        elif choice < 0.03:
            pins.static.update(draw_settings())
            for _ in range(int(rng.integers(1, 3))):
                pins.cycle(flush=1, in_valid=int(rng.random() < 0.5),
                           in_trig=int(rng.random() < 0.3),
                           status_clear=int(rng.random() < 0.2))
        elif choice < 0.05:
            valid = float(rng.choice([0.3, 0.7, 0.9, 1.0]))
            trig_rate = float(rng.choice([0.0, 0.01, 0.05, 0.2]))
            level = int(rng.integers(p.data_min // 2, p.data_max // 2))
        else:
            noise = float(rng.choice([0.0, 1.0, 4.0]))
            x = level + rng.normal(0.0, noise)
            if rng.random() < 0.03:
                x = float(rng.choice([p.data_min, p.data_max]))
            x = int(min(max(round(x), p.data_min), p.data_max))
            pins.cycle(in_valid=int(rng.random() < valid), in_data=x,
                       in_trig=int(rng.random() < trig_rate),
                       status_clear=int(rng.random() < 0.02))
    return pins.lines


SHUT_COVER = ("restart", "clear_admit", "trigger_holds", "gap", "in_trig_hold", "held_in_t")


def shut_cover(events, tally):
    """Count the shut counter's cases of the specification's cover points cp_shut_* in a run's
    events (the count before a clock is the one after the clock before), each as the counter
    table says: a trigger, an empty slot and a held sample within T leave a nonzero count, an
    admission clears it, a self-gating sample in a trigger's hold is not counted."""
    before = 0
    for event in events:
        if not event["active"]:
            before = 0
            continue
        after = event["shut"]
        entered = event["entered"]
        trig = event["withdraw"] is not None and event["withdraw"]["trig"]
        tally["restart"] += event["shut_restart"]
        if before and entered is not None and entered[1]:
            tally["clear_admit"] += check(after == 0, "an admission leaves the count")
        if before and trig:
            tally["trigger_holds"] += check(after == before, "a trigger changes the count")
        if before and entered is None and not trig and event["discarded"] is None:
            tally["gap"] += check(after == before, "an empty slot changes the count")
        if event["self_gate"] and event["in_trig_hold"] and not trig:
            tally["in_trig_hold"] += check(after == before, "a sample in a trigger's hold counts")
        if before and entered is not None and entered[2] and not event["self_gate"] and not trig:
            tally["held_in_t"] += check(after == before, "a held sample within T counts")
        before = after


def check_random(params, rng, sessions, cycles, tally=None):
    """Random sessions against the reading; returns the number of shut restarts in them."""
    restarts = 0
    for session in range(sessions):
        lines = random_session(params, rng, cycles)
        label = f"random session {session} {params}"
        _, events, record = compare(params, lines, label)
        got = check_restart_events(events, label)
        check(got == record["restarts"], f"{label}: restarts {got}, the reading "
              f"{record['restarts']}")
        restarts += len(got)
        if tally is not None:
            shut_cover(events, tally)
    return restarts


def main():
    rng = np.random.default_rng(3100)
    check_derived()
    for params in (om.REDUCED, om.DEFAULT):
        check_widths(params)
        check_rounding(params, rng)
        check_window(params, rng)
        check_trigger_table(params)
        check_selfgate_table(params)
        check_fill_tables(params)
        check_flush_table(params)
        check_reset_table(params)
        check_status_table(params)
    check_ring_table()
    # The smallest legal set (DATA_W 4, AVG_LOG2_MAX 1: N = 0 and 1 only, from the history
    # registers), as the proofs use it.
    smallest = om.Params(data_w=4, avg_log2_max=1, pre_guard_max=1, hold_max=1)
    check_widths(smallest)
    check_rounding(smallest, rng)
    check_window(smallest, rng)
    restarts = check_random(smallest, rng, 8, 800)
    restarts += check_random(om.REDUCED, rng, 24, 1500)
    restarts += check_random(om.DEFAULT, rng, 8, 1500)
    # The shut limit: the reduced and default sets and the lowest legal limits, PRE_GUARD_MAX + 1
    # (4, below HOLD_MAX 15; 8 with PRE_GUARD_MAX 7; 2 with PRE_GUARD_MAX 1), and the gate alone
    # at 2 and 3; the default widths with SHUT_LIMIT 64 for the trigger trains whose restart
    # would take hundreds of thousands of clocks at 4,096.
    low_hold = om.Params(data_w=8, avg_log2_max=3, pre_guard_max=3, hold_max=15, shut_limit=4)
    low_guard = om.Params(data_w=8, avg_log2_max=3, pre_guard_max=7, hold_max=2, shut_limit=8)
    low_two = om.Params(data_w=8, avg_log2_max=3, pre_guard_max=1, hold_max=15, shut_limit=2)
    default_64 = om.Params(shut_limit=64)
    for params in (om.REDUCED, low_hold, low_guard, low_two, om.DEFAULT):
        check_shut_table(params)
    for params, limit in ((om.REDUCED, 2), (om.REDUCED, 3), (om.DEFAULT, 2)):
        check_shut_table(params, limit)
    bounds = [
        (om.REDUCED, 2, 3, 5, 2, 12, True, False),
        (om.REDUCED, 3, 3, 15, 3, -12, True, False),
        (om.REDUCED, 0, 3, 0, 0, 4, False, False),
        (om.REDUCED, 2, 3, 15, 3, 12, True, True),
        (low_hold, 2, 3, 15, 3, 12, True, False),
        (low_hold, 1, 3, 0, 0, -4, False, False),
        (low_hold, 2, 3, 15, 3, 12, True, True),
        (low_guard, 2, 3, 2, 7, 12, True, False),
        (low_guard, 3, 3, 2, 7, 4, False, True),
        (low_two, 1, 3, 15, 1, 12, True, False),
        (low_two, 0, 3, 15, 0, -4, False, True),
        (om.DEFAULT, 4, 30, 20, 4, 120, True, False),
        (om.DEFAULT, 10, 30, 1023, 31, -31, False, False),
        (om.DEFAULT, 4, 30, 1023, 4, 120, True, True),
    ]
    for params, avg_log2, threshold, hold, guard, step, dither, trig_first in bounds:
        check_shut_bound(params, avg_log2, threshold, hold, guard, step, dither, trig_first)
    # The Bound with triggers: trains and irregular triggers, with and without pulses (confined
    # to their triggers' holds).
    trains = 0
    trains += check_shut_trains(om.REDUCED, 2, 3, 12, 3, 12, 100, 2)
    trains += check_shut_trains(om.REDUCED, 1, 3, 0, 0, 12, 100, 2)
    trains += check_shut_trains(low_hold, 2, 3, 15, 3, 12, 100, 2)
    trains += check_shut_trains(low_guard, 2, 3, 2, 7, 12, 100, 1)
    trains += check_shut_trains(low_two, 1, 3, 15, 1, 12, 100, 2)
    trains += check_shut_trains(default_64, 4, 30, 100, 4, 120, 3000, 10)
    trains += check_shut_trains(om.DEFAULT, 4, 30, 100, 4, 120, 3000, 10,
                                periods=[101, 1000, 4196])
    irregular = 0
    for seed, (params, avg_log2, threshold, hold, guard, step, pulse, decay) in enumerate([
            (om.REDUCED, 2, 3, 12, 3, 12, 100, 2),
            (om.REDUCED, 0, 3, 3, 0, -12, 100, 1),
            (low_hold, 2, 3, 15, 3, 12, 100, 2),
            (low_guard, 3, 3, 2, 7, 12, 100, 1),
            (low_two, 1, 3, 15, 1, 12, 100, 2),
            (om.DEFAULT, 4, 30, 100, 4, 120, 3000, 10)]):
        irregular += check_shut_bound_triggers(params, avg_log2, threshold, hold, guard, step,
                                               pulse, decay, 3200 + seed)
    for params in (om.REDUCED, low_hold, low_guard, low_two):
        check_shut_counter(params)
        check_shut_single(params)
    for params in (low_hold, low_guard, low_two):
        check_shut_decision_slot(params)
    shut_rng = np.random.default_rng(3101)
    lowest = om.Params(data_w=4, avg_log2_max=1, pre_guard_max=1, hold_max=1, shut_limit=2)
    tally = {name: 0 for name in SHUT_COVER}
    low_restarts = 0
    for params in (low_hold, low_guard, low_two, lowest):
        low_restarts += check_random(params, shut_rng, 6, 1500, tally)
    for name in SHUT_COVER:
        check(tally[name] > 0, f"random sessions at the lowest limits: no case of cp_shut_{name}")
    if FAILURES:
        print(f"FAIL check_model: {len(FAILURES)} failures")
        return 1
    cover = ", ".join(f"{name} {tally[name]}" for name in SHUT_COVER)
    print("PASS check_model: derived constants and extreme windows at both sets; rounding "
          "(exhaustive at the reduced set) and self-gating against exact rationals; the window "
          "against a plain sum at every N; the specification's trigger, self-gating, N = 0, "
          "2^N-th admission, ring, flush, reset and status tables; 40 random sessions against "
          f"the sample-level reading (8 of them at DATA_W 4, AVG_LOG2_MAX 1; {restarts} shut "
          "restarts); the shut limit: SHUT_LIMIT's legal range (PRE_GUARD_MAX + 1 .. 2^20, the "
          "gate alone 2 .. 2^20) and SHUT_W, the counter table row by row (8 parameter sets and "
          f"limits), the Bound table ({len(bounds)} runs), the Bound with triggers ({trains} "
          f"runs of trigger trains, {irregular} at irregular triggers), the counter's rules "
          "through the block (SHUT_LIMIT - 1 and SHUT_LIMIT self-gating samples with held ones "
          "between, a trigger holding, admission, gaps, a trigger's hold of HOLD_MAX, trains of "
          "triggers, flush, reset), a single exceeding sample counting one, the decision slot "
          "at SHUT_LIMIT = G + 1, 24 random sessions at the lowest limits "
          f"({low_restarts} restarts; counter cases: {cover})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
