"""opah-shaper model checks: the cycle model against the sample-level recursion, an independent
transaction-level reading of doc/shaper.rst, and SciPy float64 sosfilt. Exits non-zero on failure."""

import math
import sys

import numpy as np

import opah_model as om
import reference as ref

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        if len(FAILURES) <= 20:
            print("FAIL " + message)
    return condition


def random_coefs(params, rng, stable=True):
    """A quantized random section: stable (scaled to unity L1 gain) or any words at all."""
    if not stable:
        return tuple(int(rng.integers(params.coef_min, params.coef_max + 1)) for _ in range(5))
    while True:
        sos = ref.scale_peak(ref.random_stable_sos(rng, 1, max_radius=0.99), 0.9)
        try:
            return ref.quantize_sos(params, sos)[0]
        except ValueError:
            continue


def random_cascade(params, rng, max_radius=0.999, target=0.9, min_angle=math.pi / 16):
    while True:
        sos = ref.scale_peak(
            ref.random_stable_sos(rng, params.sections, max_radius=max_radius, min_angle=min_angle),
            target)
        try:
            sets = ref.quantize_sos(params, sos)
        except ValueError:
            continue
        if all(ref.pole_radius(params, coefs) < 1.0 for coefs in sets):
            return sets


# ---------------------------------------------------------------------------------------------
# Section.step against the sample-level recursion.


def check_section(params, rng, input_frac_w, cycles):
    section = om.Section(params, input_frac_w)
    golden = om.SectionRecursion(params, params.passthrough(), input_frac_w)
    align = params.guard_w - input_frac_w
    last_y = 0
    last_ovr = 0
    last_sat = 0
    counts = {"samples": 0, "clamps": 0, "swaps": 0, "flushes": 0}
    valid_rate = 0.7
    for cycle in range(cycles):
        if cycle % 500 == 0:
            valid_rate = float(rng.choice([0.1, 0.5, 0.9, 1.0]))
        valid = int(rng.random() < valid_rate)
        swap = int(rng.random() < 0.02)
        flush = int(rng.random() < 0.004)
        stable = rng.random() < 0.7
        shadow = random_coefs(params, rng, stable)
        input_w = params.data_w + input_frac_w
        x = int(rng.integers(-(1 << (input_w - 1)), 1 << (input_w - 1)))
        ovr = int(rng.random() < 0.1)
        sat_in = int(rng.random() < 0.1)
        slot_in = om.Slot(valid, swap, ovr, sat_in, x << align)
        out, sat_set = section.step(slot_in, shadow, flush)
        expected_sat_set = 0
        if flush:
            golden.clear()
            last_y = 0
            counts["flushes"] += 1
        elif valid:
            last_y, clamped = golden.filter(x)
            last_ovr = ovr
            last_sat = int(sat_in or clamped)
            expected_sat_set = int(clamped)
            counts["samples"] += 1
            counts["clamps"] += int(clamped)
        if swap:
            golden.set_coefs(shadow)
            counts["swaps"] += 1
        expected = om.Slot(valid and not flush, swap, last_ovr, last_sat, last_y)
        if not check(out == expected and sat_set == expected_sat_set,
                     f"section {params} frac {input_frac_w} cycle {cycle}: {out} sat_set {sat_set},"
                     f" expected {expected} {expected_sat_set}"):
            return counts
        check(params.y_min <= out.data <= params.y_max, "section output outside [Y_MIN, Y_MAX]")
    return counts


# ---------------------------------------------------------------------------------------------
# Independent transaction-level reading of the specification, for whole pin sequences.


def full_pins(params, line):
    pins = dict(om.PIN_DEFAULTS)
    pins.update(line)
    pins["adc_data"] = om.to_signed(pins["adc_data"], params.data_w)
    pins["trig_threshold"] = om.to_signed(pins["trig_threshold"], params.data_w)
    return pins


def golden_outputs(params, lines):
    """Expected outputs per cycle, from the specification's rules at sample and event level."""
    lines = [full_pins(params, line) for line in lines]
    count = len(lines)
    sections = params.sections
    latency = params.latency
    reset_frame = om.frame_bits(params, [params.passthrough()] * sections)

    outputs_at = {}     # cycle -> (out_data, ovr, sat)
    sat_sets = []       # (cycle, section)
    error_sets = set()  # cycles
    clears = set()      # cycles
    busy_cycles = set()
    disarm_cycles = set()
    sdo_at = [0] * (count + 1)

    def reset_state():
        return {
            "chain": list(reset_frame),
            "count": 0,
            "bad": False,
            "cascade": om.Cascade(params),
            "last_commit": None,
        }

    state = reset_state()
    sdo_at[0] = reset_frame[0]
    for cycle, pins in enumerate(lines):
        if not pins["rst_n"]:
            state = reset_state()
            for key in [key for key in outputs_at if key >= cycle]:
                del outputs_at[key]
            sat_sets = [event for event in sat_sets if event[0] < cycle]
            for collection in (error_sets, clears, busy_cycles, disarm_cycles):
                for key in [key for key in collection if key >= cycle]:
                    collection.discard(key)
            sdo_at[cycle] = reset_frame[0]
            sdo_at[cycle + 1] = reset_frame[0]
            continue
        captured = cycle >= 2 and all(lines[index]["rst_n"] for index in (cycle - 2, cycle - 1))
        if not captured:
            sdo_at[cycle + 1] = state["chain"][0]
            continue
        flush = pins["flush"]
        if flush:
            for key in [key for key in outputs_at if cycle < key <= cycle + latency]:
                del outputs_at[key]
            sat_sets = [event for event in sat_sets if event[0] <= cycle]
            disarm_cycles.add(cycle + 1)
            state["cascade"].clear()
        busy = cycle in busy_cycles
        accepted = False
        load = pins["coef_load"]
        commit = pins["coef_commit"]
        if busy:
            if load or commit:
                state["bad"] = True
                error_sets.add(cycle + 1)
        else:
            if load:
                state["chain"] = state["chain"][1:] + [pins["coef_data"]]
                state["count"] = min(state["count"] + 1, params.frame_bits + 1)
            if commit:
                if state["count"] == params.frame_bits and not state["bad"]:
                    accepted = True
                else:
                    error_sets.add(cycle + 1)
                state["count"] = 0
                state["bad"] = False
        if pins["adc_valid"] and not flush:
            out_data, _, sat, clamped = state["cascade"].filter(pins["adc_data"])
            outputs_at[cycle + latency] = (out_data, pins["adc_ovr"], int(sat))
            for index, was_clamped in enumerate(clamped):
                if was_clamped:
                    sat_sets.append((cycle + 2 + index, index))
        if accepted:
            chain = state["chain"]
            words = []
            for start in range(0, params.frame_bits, params.coef_w):
                value = int("".join(str(bit) for bit in chain[start:start + params.coef_w]), 2)
                words.append(om.to_signed(value, params.coef_w))
            sets = [tuple(words[index * 5:index * 5 + 5]) for index in range(sections)]
            state["cascade"].set_coefs(sets)
            busy_cycles.update(range(cycle + 1, cycle + 1 + sections))
        if pins["status_clear"]:
            clears.add(cycle + 1)
        sdo_at[cycle + 1] = state["chain"][0]

    expected = []
    hold = {"out_data": 0, "out_ovr": 0, "out_sat": 0}
    sticky = 0
    error = 0
    armed = False
    sat_by_cycle = {}
    for cycle_set, index in sat_sets:
        sat_by_cycle[cycle_set] = sat_by_cycle.get(cycle_set, 0) | (1 << index)
    for cycle, pins in enumerate(lines):
        if not pins["rst_n"]:
            hold = {"out_data": 0, "out_ovr": 0, "out_sat": 0}
            sticky = 0
            error = 0
            armed = False
            expected.append({name: 0 for name in om.OUTPUT_PINS} | {"coef_sdo": sdo_at[cycle]})
            continue
        if cycle in disarm_cycles:
            armed = False
        trig = 0
        valid = 0
        if cycle in outputs_at:
            valid = 1
            out_data, ovr, sat = outputs_at[cycle]
            hold = {"out_data": out_data, "out_ovr": ovr, "out_sat": sat}
            settings = lines[cycle - 2]
            value = om.disc_value(params, out_data, settings["trig_negative"])
            threshold = settings["trig_threshold"]
            if armed and value >= threshold:
                trig = 1
                armed = False
            elif not armed and value < threshold - settings["trig_hysteresis"]:
                armed = True
        sets = sat_by_cycle.get(cycle, 0)
        if cycle in clears:
            sticky = 0
            error = 0
        sticky |= sets
        if cycle in error_sets:
            error = 1
        expected.append({
            "out_valid": valid,
            "out_data": hold["out_data"],
            "out_ovr": hold["out_ovr"],
            "out_sat": hold["out_sat"],
            "trig_pulse": trig,
            "coef_busy": int(cycle in busy_cycles),
            "coef_error": error,
            "coef_sdo": sdo_at[cycle],
            "sat_sticky": sticky,
        })
    return expected


def run_block(params, lines):
    block = om.Block(params)
    return [block.step(line) for line in lines]


def compare_block(params, lines, label):
    got = run_block(params, lines)
    want = golden_outputs(params, lines)
    mismatches = 0
    for cycle, (have, expect) in enumerate(zip(got, want, strict=True)):
        if have != expect:
            mismatches += 1
            if mismatches <= 3:
                diff = {name: (have[name], expect[name])
                        for name in om.OUTPUT_PINS if have[name] != expect[name]}
                check(False, f"{label} {params} cycle {cycle}: model vs spec reading {diff}")
    return got, mismatches


class Stimulus:
    """A host and an ADC on the pins, one line per cycle."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.lines = []
        self.settings = {"trig_threshold": 0, "trig_hysteresis": 0, "trig_negative": 0}
        self.valid_rate = 0.8

    def adc(self):
        rng = self.rng
        params = self.params
        line = dict(self.settings)
        line["adc_valid"] = int(rng.random() < self.valid_rate)
        kind = rng.random()
        if kind < 0.05:
            line["adc_data"] = int(rng.choice([params.data_min, params.data_max]))
        else:
            line["adc_data"] = int(rng.integers(params.data_min, params.data_max + 1)) // 4
        line["adc_ovr"] = int(rng.random() < 0.05)
        return line

    def cycle(self, **pins):
        line = self.adc()
        line.update(pins)
        self.lines.append(line)

    def reset(self, cycles):
        for _ in range(cycles):
            self.cycle(rst_n=0)

    def frame(self, bits, gap_rate=0.0, together=False, commit=True):
        for index, bit in enumerate(bits):
            while self.rng.random() < gap_rate:
                self.cycle()
            last = index == len(bits) - 1
            self.cycle(coef_load=1, coef_data=bit, coef_commit=int(together and last))
        if commit and not (together and bits):
            self.cycle(coef_commit=1)


def random_session(params, rng, cycles):
    """Random operation: good and bad frames, swaps, flush, reset, clears, trigger settings."""
    stim = Stimulus(params, rng)
    stim.reset(3)
    while len(stim.lines) < cycles:
        choice = rng.random()
        if choice < 0.35:
            sets = [random_coefs(params, rng, rng.random() < 0.85) for _ in range(params.sections)]
            bits = om.frame_bits(params, sets)
            mode = rng.random()
            if mode < 0.15:
                bits = bits[:-1]
            elif mode < 0.25:
                bits = bits + [1]
            stim.frame(bits, gap_rate=float(rng.choice([0.0, 0.05, 0.5])),
                       together=rng.random() < 0.3)
            if rng.random() < 0.3:
                # Loads and commits in the busy cycles after the commit.
                for _ in range(int(rng.integers(1, params.sections + 3))):
                    stim.cycle(coef_load=int(rng.random() < 0.5),
                               coef_commit=int(rng.random() < 0.3),
                               coef_data=int(rng.integers(0, 2)))
        elif choice < 0.45:
            stim.valid_rate = float(rng.choice([0.0, 0.2, 0.5, 0.9, 1.0]))
        elif choice < 0.5:
            stim.cycle(flush=1)
        elif choice < 0.53:
            stim.reset(int(rng.integers(1, 4)))
        elif choice < 0.58:
            stim.cycle(status_clear=1)
        elif choice < 0.63:
            stim.settings = {
                "trig_threshold": int(rng.integers(params.data_min, params.data_max + 1)) // 8,
                "trig_hysteresis": int(rng.integers(0, 1 << (params.data_w - 3))),
                "trig_negative": int(rng.integers(0, 2)),
            }
        else:
            for _ in range(int(rng.integers(1, 60))):
                stim.cycle(status_clear=int(rng.random() < 0.01), flush=int(rng.random() < 0.003))
    return stim.lines


# ---------------------------------------------------------------------------------------------
# Directed checks.


def check_release(params):
    lines = [{"rst_n": 0}] * 3 + [{"adc_valid": 1, "adc_data": 10 + index} for index in range(12)]
    outs = run_block(params, lines)
    first_high = 3
    valid_cycles = [cycle for cycle, out in enumerate(outs) if out["out_valid"]]
    check(valid_cycles and valid_cycles[0] == first_high + 2 + params.latency,
          f"release {params}: first output in cycle {valid_cycles[:1]}")
    check(outs[valid_cycles[0]]["out_data"] == 12, "release: first captured sample is cycle r+1's")
    check(all(all(value == 0 for value in out.values()) for out in outs[:first_high + 2]),
          "release: outputs not at reset value up to cycle r+1")


def check_latency_and_swaps(params, rng):
    """Block against the chained sample-level recursion: latency, holds, swap boundaries."""
    stim = Stimulus(params, rng)
    stim.reset(3)
    stim.valid_rate = 0.6
    for _ in range(5):
        stim.cycle()
    set_history = []
    for round_index in range(6):
        sets = random_cascade(params, rng, max_radius=0.99)
        stim.frame(om.frame_bits(params, sets), gap_rate=0.1, together=round_index % 2 == 1)
        set_history.append(sets)
        for _ in range(int(rng.integers(params.sections + 1, 80))):
            stim.cycle()
    block = om.Block(params)
    cascade = om.Cascade(params)
    pending = []
    swaps = 0
    last = {"out_data": 0, "out_ovr": 0, "out_sat": 0}
    busy_expect = set()
    latencies = set()
    next_set = 0
    for cycle, line in enumerate(stim.lines):
        out = block.step(line)
        if pending and pending[0][0] == cycle:
            _, data, ovr, sat, in_cycle = pending.pop(0)
            check(out["out_valid"] == 1 and out["out_data"] == data and out["out_ovr"] == ovr
                  and out["out_sat"] == sat, f"latency/swap {params} cycle {cycle}: {out}")
            latencies.add(cycle - in_cycle)
            last = {"out_data": data, "out_ovr": ovr, "out_sat": sat}
        else:
            check(out["out_valid"] == 0 and all(out[key] == last[key] for key in last),
                  f"hold {params} cycle {cycle}: {out}")
        check(out["coef_busy"] == int(cycle in busy_expect), f"busy {params} cycle {cycle}")
        if block.events["captured"] and line.get("adc_valid"):
            data, _, sat, _ = cascade.filter(om.to_signed(line["adc_data"], params.data_w))
            pending.append((cycle + params.latency, data, line.get("adc_ovr", 0), int(sat), cycle))
        if block.events["accepted"]:
            cascade.set_coefs(set_history[next_set])
            next_set += 1
            swaps += 1
            busy_expect.update(range(cycle + 1, cycle + 1 + params.sections))
    check(latencies == {params.latency}, f"latency {params}: {sorted(latencies)}")
    check(swaps == len(set_history), f"swaps {params}: {swaps} of {len(set_history)} accepted")
    return swaps


def check_single_set(params, rng):
    """Block against Block.cascade_filter (section_filter chained), one set, random valid."""
    sets = random_cascade(params, rng, max_radius=0.995)
    stim = Stimulus(params, rng)
    stim.valid_rate = 0.0
    stim.reset(3)
    stim.cycle()
    stim.cycle()
    stim.frame(om.frame_bits(params, sets))
    stim.cycle()
    stim.cycle()
    stim.valid_rate = 0.5
    for _ in range(3000):
        stim.cycle()
    outs = run_block(params, stim.lines)
    samples = [om.to_signed(line["adc_data"], params.data_w)
               for line in stim.lines if line.get("adc_valid") and line.get("rst_n", 1)]
    produced = [(out["out_data"], out["out_sat"]) for out in outs if out["out_valid"]]
    out_data, sat, _ = om.Block.cascade_filter(params, sets, samples)
    expected = list(zip(out_data, [int(flag) for flag in sat]))
    check(produced == expected[:len(produced)] and len(expected) - len(produced) <= params.latency,
          f"single set {params}: Block differs from chained section_filter")
    return len(produced)


def check_frames(params, rng):
    sets = [random_coefs(params, rng, False) for _ in range(params.sections)]
    bits = om.frame_bits(params, sets)
    check(len(bits) == params.frame_bits, "frame length")
    check(om.coefsets_from_bits(params, bits) == [om.normalize_coefs(params, s) for s in sets],
          "frame round trip")
    extremes = [(params.coef_min, params.coef_max, 0, -1, params.coef_one)] * params.sections
    check(om.coefsets_from_bits(params, om.frame_bits(params, extremes)) == extremes,
          "frame round trip at the extremes")
    # Readback: the reset frame, then each committed frame, in send order while the next shifts in.
    block = om.Block(params)
    for _ in range(3):
        block.step({"rst_n": 0})
    block.step({})
    block.step({})
    previous = om.frame_bits(params, [params.passthrough()] * params.sections)
    for _ in range(3):
        new_sets = [random_coefs(params, rng, False) for _ in range(params.sections)]
        new_bits = om.frame_bits(params, new_sets)
        readback = [block.step({"coef_load": 1, "coef_data": bit})["coef_sdo"] for bit in new_bits]
        check(readback == previous, f"readback {params}")
        block.step({"coef_commit": 1})
        check(block.events["accepted"] == 1, "readback frame accepted")
        for _ in range(params.sections + 1):
            block.step({})
        active = [section.active for section in block.sections]
        check(active == [om.normalize_coefs(params, s) for s in new_sets], "swapped set = frame")
        previous = new_bits


def check_loader_directed(params, rng):
    """Bad counts, busy refusal, load and commit in one clock, clear racing an error."""
    good = om.frame_bits(params, [random_coefs(params, rng) for _ in range(params.sections)])
    stim = Stimulus(params, rng)
    stim.valid_rate = 0.5
    stim.reset(3)
    stim.cycle()
    stim.cycle()
    marks = {}

    def mark(name):
        marks[name] = len(stim.lines)

    for name, bits in (("zero", []), ("short", good[:-1]), ("long", good + [0]),
                       ("far", good * 2 + [1] * 7)):
        stim.frame(bits)
        mark(name)
        stim.cycle(status_clear=1)
        stim.cycle()
    stim.frame(good, together=True)
    mark("together_good")
    stim.cycle(coef_load=1, coef_data=1)           # refused: busy
    stim.cycle(coef_commit=1)                      # refused: busy
    for _ in range(params.sections):
        stim.cycle()
    stim.frame(good)                               # marked bad in the busy cycles: fails
    mark("bad_marked")
    stim.frame(good + [1], together=True)          # FRAME_BITS + 1 with the commit's bit: fails
    mark("together_long")
    stim.cycle(status_clear=1, coef_commit=1)      # clear racing a new error: the error wins
    mark("race")
    stim.cycle()
    stim.cycle(status_clear=1)
    mark("cleared")
    stim.cycle()
    outs, mismatches = compare_block(params, stim.lines, "loader directed")
    block = om.Block(params)
    accepted = [cycle for cycle, line in enumerate(stim.lines)
                if block.step(line) is not None and block.events["accepted"]]
    check(accepted == [marks["together_good"] - 1], f"loader directed: accepted at {accepted}")
    check(outs[marks["zero"]]["coef_error"] == 1, "commit of 0 bits sets coef_error")
    check(outs[marks["race"]]["coef_error"] == 1, "error wins over a same-edge clear")
    check(outs[marks["cleared"]]["coef_error"] == 0, "status_clear clears coef_error")
    return mismatches


def check_saturation(params, rng):
    """Clamped values are exactly the range ends, never wrapped; output rounding never overflows."""
    clamps_high = clamps_low = 0
    top = (params.y_max + (1 << (params.guard_w - 1))) >> params.guard_w
    edges = [params.y_min, params.y_min + 1, params.y_max - 1, params.y_max, 0, -1,
             (1 << (params.guard_w - 1)) - 1, 1 << (params.guard_w - 1)]
    if params.sample_w <= 16:
        values = range(params.y_min, params.y_max + 1)
    else:
        values = edges + [int(v) for v in rng.integers(params.y_min, params.y_max + 1, 100000)]
    for value in values:
        rounded = om.round_output(params, value)
        if not params.data_min <= rounded <= params.data_max:
            check(False, f"output rounding of {value} gives {rounded}")
            break
    check(top == params.data_max, "Y_MAX rounds to the largest output")
    # Sections with gains above 1 driven at full scale, both polarities.
    for gain_words in ((3 * params.coef_one // 2, 0, 0, 0, 0),
                       (params.coef_max, params.coef_max, params.coef_max, params.coef_min, 0),
                       (params.coef_one, 0, 0, -2 * params.coef_one + 8, params.coef_one - 4)):
        for input_frac_w in (0, params.guard_w):
            input_w = params.data_w + input_frac_w
            full = [(1 << (input_w - 1)) - 1] * 30 + [-(1 << (input_w - 1))] * 30
            noise = [int(v) for v in rng.integers(-(1 << (input_w - 1)), 1 << (input_w - 1), 200)]
            outputs, clamped = om.section_filter(params, gain_words, full + noise, input_frac_w)
            section = om.SectionRecursion(params, gain_words, input_frac_w)
            for sample, y, was_clamped in zip(full + noise, outputs, clamped):
                b0, b1, b2, a1, a2 = section.coefs
                x1, x2 = section.x_hist
                y1, y2 = section.y_hist
                exact = ((b0 * sample + b1 * x1 + b2 * x2) << section.align) - a1 * y1 - a2 * y2
                real = math.floor((exact + (1 << (params.coef_frac - 1))) / params.coef_one)
                section.filter(sample)
                if was_clamped:
                    want = params.y_max if real > 0 else params.y_min
                    check(y == want and (real > params.y_max or real < params.y_min),
                          f"clamp {params}: {y} for exact {real}")
                    clamps_high += int(y == params.y_max)
                    clamps_low += int(y == params.y_min)
                else:
                    check(y == real, f"unclamped {params}: {y} vs {real}")
    check(clamps_high > 0 and clamps_low > 0, "saturation check clamped both ways")
    return clamps_high, clamps_low


def check_accuracy(params, rng, filters, length):
    """Model against float64 sosfilt, outside saturation: within 2 LSB where the specification's
    budget (bound + 0.5) is below 2 LSB, and always within error_bound + 0.5."""
    worst = []
    for index in range(filters):
        if index == 0:
            radius, angle = 0.999, math.pi / 16
        elif index == 1:
            radius, angle = 0.995, math.pi / 4
        else:
            radius, angle = None, None
        if radius is None:
            sets = random_cascade(params, rng, max_radius=0.999)
        else:
            # The later sections are drawn again until the scaled numerators fit Q2.24.
            sets = None
            while sets is None:
                sos = ref.random_stable_sos(rng, params.sections, max_radius=0.95)
                sos[0] = ref.section_sos(radius, angle, 1.0, 0.0)
                try:
                    sets = ref.quantize_sos(params, ref.scale_peak(sos, 0.9))
                except ValueError:
                    continue
        bound = ref.error_bound(params, sets)
        samples = [int(v) for v in rng.integers(params.data_min, params.data_max + 1, length)]
        samples[length // 2:length // 2 + 200] = [params.data_max] * 200
        out_data, sat, _ = om.cascade_filter(params, sets, samples)
        check(not any(sat), f"accuracy filter {index} clamped")
        reference = ref.sosfilt_reference(params, sets, samples)
        error = float(np.max(np.abs(np.asarray(out_data, np.float64) - reference)))
        radius_max = max(ref.pole_radius(params, coefs) for coefs in sets)
        worst.append((error, bound))
        applies = bound + 0.5 <= 2.0
        print(f"  accuracy {params.data_w}/{params.coef_w}/{params.coef_frac}/{params.guard_w} "
              f"filter {index}: max radius {radius_max:.4f}, max |error| {error:.4f} LSB, "
              f"bound + 0.5 = {bound + 0.5:.4f} LSB, "
              f"2 LSB target {'applies' if applies else 'n/a (budget above 2 LSB)'}")
        check(error <= bound + 0.5 + 1e-9, f"accuracy {params} filter {index}: {error} > bound")
        if applies:
            check(error <= 2.0, f"accuracy {params} filter {index}: {error} > 2 LSB")
    return worst


def check_error_table():
    # The last row is a double real pole p = exp(-40 ns / 5 us), an RC^2 section at tau = 5 us.
    table = [(0.99, math.pi / 16, 327), (0.995, math.pi / 16, 652), (0.999, math.pi / 16, 3254),
             (0.999, math.pi / 4, 854), (math.exp(-40.0e-9 / 5.0e-6), 0.0, 15750)]
    for radius, angle, figure in table:
        norm = ref.recursive_l1(radius, angle)
        guard_w = om.DEFAULT.guard_w
        print(f"  ||1/A||_1 at radius {radius:.5f}, angle {angle:.4f}: {norm:.1f} "
              f"(specification {figure}), {norm * 2.0**-(guard_w + 1):.4f} LSB "
              f"at GUARD_W {guard_w}")
        check(abs(norm - figure) <= 1.0, f"error table {radius} {angle}: {norm} vs {figure}")


def main():
    print("check_model: specification error table")
    check_error_table()
    for params, seed in ((om.DEFAULT, 1), (om.REDUCED, 2)):
        rng = np.random.default_rng(seed)
        print(f"check_model: {params}")
        for frac in (0, params.guard_w):
            counts = check_section(params, rng, frac, 6000)
            print(f"  Section.step vs section_filter, input_frac_w {frac}: " +
                  ", ".join(f"{value} {key}" for key, value in counts.items()))
        check_release(params)
        swaps = check_latency_and_swaps(params, rng)
        print(f"  Block vs chained recursion: latency {params.latency}, holds, {swaps} swaps")
        produced = check_single_set(params, rng)
        print(f"  Block vs Block.cascade_filter (section_filter chained): {produced} samples")
        check_frames(params, rng)
        print("  frame round trip and readback")
        check_loader_directed(params, rng)
        print("  loader directed: counts, busy refusal, load with commit, clear race")
        total = 0
        for session in range(4):
            lines = random_session(params, np.random.default_rng(100 * seed + session), 6000)
            outs, mismatches = compare_block(params, lines, f"random session {session}")
            total += len(lines)
            check(any(out["trig_pulse"] for out in outs), "random session fired no trigger")
        print(f"  Block vs transaction-level reading of the specification: {total} random cycles")
        high, low = check_saturation(params, rng)
        print(f"  saturation: {high} clamps high, {low} low, all exact range ends; "
              "output rounding in range")
        check_accuracy(params, rng, 6, 4000)
    if FAILURES:
        print(f"FAIL model: {len(FAILURES)} failures")
        return 1
    print("PASS model: default and reduced parameter sets")
    return 0


if __name__ == "__main__":
    sys.exit(main())
