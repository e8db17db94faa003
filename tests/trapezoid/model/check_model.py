"""opah_trapezoid model checks: the cycle model against an independent reading of
doc/trapezoid.rst (the closed-form impulse response convolved with each capture's samples, exact
in integers and in float64 with numpy, mapped to cycles by the pipeline, flush, reset and capture
rules), the impulse response and width derivations, the worst-case inputs, the modular
accumulation, the scaling and the specification's cycle tables. Exits non-zero on failure."""

import bisect
import math
import sys
from fractions import Fraction

import numpy as np

import opah_trapezoid_model as om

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


def impulse_response(k, m, decay, frac):
    """h(j) x 2^DECAY_FRAC from the specification's table (rise, flat, fall, last tap), as
    integers: M = decay / 2^frac. Length k + l."""
    l = k + m
    one = 1 << frac
    taps = []
    for j in range(k):
        taps.append(decay + one * (j + 1))
    for _ in range(k, l):
        taps.append(one * k)
    for j in range(l, k + l - 1):
        taps.append(one * (k + l - 1 - j) - decay)
    taps.append(-decay)
    return taps


def impulse_response_float(k, m, decay_value):
    """h(j) in float64 for a real M, from the same table."""
    l = k + m
    taps = [decay_value + j + 1 for j in range(k)]
    taps += [float(k)] * m
    taps += [k + l - 1 - j - decay_value for j in range(l, k + l - 1)]
    taps.append(-decay_value)
    return np.array(taps, dtype=np.float64)


def sum_abs_formula(k, m, decay_value):
    """sum abs(h) = k l + (q + 1)(2M - q), q = min(floor(M), k - 1)."""
    q = min(math.floor(decay_value), k - 1)
    return k * (k + m) + (q + 1) * (2 * decay_value - q)


def clamp_settings(params, pins):
    """The capture table: working values and whether a clamp sets config_error."""
    p = params
    rise, flat = pins["rise"], pins["flat"]
    values = {
        "k": 1 if rise == 0 else (p.rise_max if rise > p.rise_max else rise),
        "m": p.flat_max if flat > p.flat_max else flat,
        "decay": pins["decay"],
        "trap_shift": p.shift_max if pins["trap_shift"] > p.shift_max else pins["trap_shift"],
        "energy_shift": (p.shift_max if pins["energy_shift"] > p.shift_max
                         else pins["energy_shift"]),
        "peak_delay": p.peak_max if pins["peak_delay"] > p.peak_max else pins["peak_delay"],
    }
    clamped = (rise == 0 or rise > p.rise_max or flat > p.flat_max
               or pins["trap_shift"] > p.shift_max or pins["energy_shift"] > p.shift_max
               or pins["peak_delay"] > p.peak_max)
    return values, int(clamped)


def rounded(s_word, total, width):
    """round half up of s_word / 2^total, then the range of a width-bit output:
    (out, sat, value before the clamp)."""
    value = (2 * s_word + (1 << total)) // (1 << (total + 1))
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return min(max(value, low), high), int(value < low or value > high), value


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


class Epoch:
    """The samples between two captures, with the settings of the first."""

    def __init__(self, capture_cycle, reason, values, clamped):
        self.capture_cycle = capture_cycle
        self.reason = reason
        self.values = values
        self.clamped = clamped
        self.k = values["k"]
        self.m = values["m"]
        self.l = self.k + self.m
        self.samples = []
        self.events = []
        self.survived = 0


def golden(params, lines):
    """Expected outputs per cycle and the sample-level record of a pin sequence."""
    p = params
    lines = [full_pins(params, line) for line in lines]
    if lines and lines[0]["rst_n"]:
        raise ValueError("a pin sequence starts in reset")
    count = len(lines)
    active = active_cycles(lines)
    judged = [active[c] and c + 1 < count and bool(lines[c + 1]["rst_n"]) for c in range(count)]
    record = {"epochs": [], "samples": [], "discarded": [], "dropped": [], "cut": [],
              "unclocked": [], "orphans": [], "clamps": [], "clears": [], "trap": [],
              "energy": []}
    current = None
    first = True
    for cycle, pins in enumerate(lines):
        if not active[cycle]:
            current = None
            first = True
            if pins["in_valid"]:
                record["unclocked"].append(cycle)
            continue
        if not judged[cycle]:
            if pins["in_valid"]:
                record["cut"].append(cycle)
            continue
        if first or pins["flush"]:
            values, clamped = clamp_settings(p, pins)
            current = Epoch(cycle, "reset" if first else "flush", values, clamped)
            record["epochs"].append(current)
            if clamped:
                record["clamps"].append(cycle)
        first = False
        if pins["in_trig"] and not pins["in_valid"]:
            record["orphans"].append(cycle)
        if pins["status_clear"]:
            record["clears"].append(cycle)
        if pins["flush"]:
            if pins["in_valid"]:
                record["discarded"].append(cycle)
            continue
        if pins["in_valid"]:
            current.samples.append({"cycle": cycle, "x": pins["in_data"],
                                    "trig": pins["in_trig"]})

    trap_at = {}
    energy_at = {}
    frac = p.decay_frac
    for number, epoch in enumerate(record["epochs"]):
        samples = epoch.samples
        if not samples:
            continue
        values = epoch.values
        taps = impulse_response(epoch.k, epoch.m, values["decay"], frac)
        x_int = np.array([sample["x"] for sample in samples], dtype=np.int64)
        exact = np.convolve(x_int, np.array(taps, dtype=np.int64))[:len(samples)]
        taps_float = impulse_response_float(epoch.k, epoch.m, values["decay"] / (1 << frac))
        conv = np.convolve(x_int.astype(np.float64), taps_float)[:len(samples)]
        for n, sample in enumerate(samples):
            cycle = sample["cycle"]
            dropped = any(c < count and lines[c]["flush"] and judged[c]
                          for c in (cycle + 1, cycle + 2))
            fate = "out"
            if dropped:
                fate = "dropped"
            elif cycle + om.LATENCY >= count or not all(
                    active[cycle + 1:cycle + om.LATENCY + 1]):
                # A reset in any cycle up to the output's clears the sample in flight (a reset
                # pulse leaves only two cycles inactive).
                fate = "cut"
            s_word = int(exact[n])
            trap, sat, _ = rounded(s_word, frac + values["trap_shift"], p.data_w)
            reference = float(conv[n]) / float(1 << values["trap_shift"])
            sample.update({"epoch": number, "n": n, "s": s_word, "s_float": float(conv[n]),
                           "trap": trap, "sat": sat, "ref": reference, "fate": fate,
                           "applies": int(not sat and p.data_min <= reference <= p.data_max),
                           "out_cycle": cycle + om.LATENCY if fate == "out" else None})
            record["samples"].append(sample)
            if fate == "out":
                epoch.survived = n + 1
                trap_at[cycle + om.LATENCY] = (trap, sat)
                record["trap"].append(sample)
            elif fate == "dropped":
                record["dropped"].append(cycle)
            else:
                record["cut"].append(cycle)
        # Captures over the samples that reach s3: a trigger with no capture pending takes the
        # sample peak_delay later; triggers up to that sample flag it.
        triggers = [n for n in range(epoch.survived) if samples[n]["trig"]]
        delay = values["peak_delay"]
        free_from = 0
        for n_t in triggers:
            if n_t < free_from:
                continue
            n_e = n_t + delay
            free_from = n_e + 1
            if n_e >= epoch.survived:
                break
            pileup = int(any(n_t < other <= n_e for other in triggers))
            energy, energy_sat, _ = rounded(samples[n_e]["s"], frac + values["energy_shift"],
                                            p.energy_w)
            reference = samples[n_e]["s_float"] / float(1 << values["energy_shift"])
            event = {"epoch": number, "trigger": n_t, "sample": n_e,
                     "trigger_cycle": samples[n_t]["cycle"], "sample_cycle": samples[n_e]["cycle"],
                     "cycle": samples[n_e]["out_cycle"], "energy": energy, "sat": energy_sat,
                     "pileup": pileup, "ref": reference, "s": samples[n_e]["s"],
                     "peak_delay": delay,
                     "applies": int(not energy_sat
                                    and p.energy_min <= reference <= p.energy_max)}
            epoch.events.append(event)
            record["energy"].append(event)
            energy_at[event["cycle"]] = (energy, energy_sat, pileup)

    # Pins cycle by cycle: held outputs, and the sticky flags from their causes and clears.
    outputs = []
    hold = {"trap_data": 0, "trap_sat": 0, "energy": 0, "energy_sat": 0, "energy_pileup": 0}
    clamps, orphans, clears = record["clamps"], record["orphans"], record["clears"]
    start = None
    for cycle in range(count):
        if not active[cycle]:
            hold = dict.fromkeys(hold, 0)
            start = None
            outputs.append(dict.fromkeys(om.OUTPUT_PINS, 0))
            continue
        if start is None:
            start = cycle
        if cycle in trap_at:
            hold["trap_data"], hold["trap_sat"] = trap_at[cycle]
        if cycle in energy_at:
            hold["energy"], hold["energy_sat"], hold["energy_pileup"] = energy_at[cycle]
        position = bisect.bisect_right(clears, cycle - 2) - 1
        floor = max(start, clears[position]) if position >= 0 else start

        def flag(causes, low=floor, high=cycle - 2):
            index = bisect.bisect_left(causes, low)
            return int(index < len(causes) and causes[index] <= high)

        outputs.append({
            "trap_valid": int(cycle in trap_at),
            "trap_data": hold["trap_data"],
            "trap_sat": hold["trap_sat"],
            "energy_valid": int(cycle in energy_at),
            "energy": hold["energy"],
            "energy_sat": hold["energy_sat"],
            "energy_pileup": hold["energy_pileup"],
            "config_error": flag(clamps),
            "trig_orphan": flag(orphans),
        })
    return outputs, record


# ---------------------------------------------------------------------------------------------
# The cycle model against the reading above.


def run_block(params, lines):
    block = om.Block(params)
    outs = []
    events = []
    for line in lines:
        outs.append(block.step(line))
        events.append(block.events)
    return outs, events


def compare(params, lines, label, played=None):
    """Cycle model vs golden on every output every cycle, and the model's per-cycle record
    against the sample-level one. Returns (outputs, events, record)."""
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
    model_s = {event["trap"][2]: event["trap"][3] for event in events if event["trap"]}
    for sample in record["trap"]:
        if not check(model_s.get(sample["cycle"]) == sample["s"],
                     f"{label}: S word of the sample of cycle {sample['cycle']}: model "
                     f"{model_s.get(sample['cycle'])}, convolution {sample['s']}"):
            break
        if not check(sample["s_float"] * float(1 << params.decay_frac) == float(sample["s"]),
                     f"{label}: float64 convolution not exact at cycle {sample['cycle']}"):
            break
    discarded = [event["discarded"] for event in events if event["discarded"] is not None]
    dropped = sorted(cycle for event in events for cycle in event["dropped"])
    check(discarded == record["discarded"] and dropped == record["dropped"],
          f"{label}: flushed samples differ (discarded {len(discarded)} vs "
          f"{len(record['discarded'])}, dropped {len(dropped)} vs {len(record['dropped'])})")
    return outs, events, record


# ---------------------------------------------------------------------------------------------
# Derivations.

SPEC_TABLE = {
    "default": {"A_W": 17, "D_W": 18, "P_W": 25, "MD_W": 42, "R_W": 43,
                "HSUM_MAX": 8_606_776_832, "S_W": 50, "SHIFT_MAX": 41, "RISE_PIN_W": 9,
                "FLAT_PIN_W": 9, "SHIFT_PIN_W": 6, "PEAK_PIN_W": 11, "LINE1_DELAY_MAX": 256,
                "LINE1_DEPTH": 256, "LINE2_DELAY_MAX": 512, "LINE2_DEPTH": 512,
                "PEAK_COUNT_W": 10, "LATENCY": 4},
    "reduced": {"A_W": 9, "D_W": 10, "P_W": 12, "MD_W": 22, "R_W": 23, "HSUM_MAX": 66_672,
                "S_W": 25, "SHIFT_MAX": 20, "RISE_PIN_W": 4, "FLAT_PIN_W": 4, "SHIFT_PIN_W": 5,
                "PEAK_PIN_W": 6, "LINE1_DELAY_MAX": 8, "LINE1_DEPTH": 8, "LINE2_DELAY_MAX": 16,
                "LINE2_DEPTH": 16, "PEAK_COUNT_W": 5, "LATENCY": 4},
}
# Worst-case abs(S) in log2 as the specification states it, and the shift from which the
# trapezoid cannot saturate.
SPEC_WORST_LOG2 = {"default": 48.003, "reduced": 23.02}
SPEC_SAFE_SHIFT = {"default": 27, "reduced": 14}


def set_name(params):
    return "default" if params is om.DEFAULT else "reduced"


def check_widths(params):
    name = set_name(params)
    derived = params.derived()
    for key, value in SPEC_TABLE[name].items():
        check(derived[key] == value, f"{name} {key} = {derived[key]}, the table says {value}")
    line1_bits = params.line1_depth * params.data_w
    line2_bits = params.line2_depth * params.a_w
    if name == "default":
        check(line1_bits == 4096 and line2_bits == 8704, f"memories {line1_bits} {line2_bits}")
    else:
        check(line1_bits == 64 and line2_bits == 144, f"memories {line1_bits} {line2_bits}")
    # HSUM_MAX < 2^(S_W - DATA_W) and the bound on abs(S) below 2^(S_W-1).
    check(params.hsum_max < 1 << (params.s_w - params.data_w)
          and (params.hsum_max << (params.data_w - 1)) < 1 << (params.s_w - 1),
          f"{name}: S_W does not hold the bound")
    check(params.s_w <= 53, f"{name}: S_W above 53")


def check_impulse_response(params, rng):
    """The table's h against the recursion's impulse response, sum h = k l, the sum of
    magnitudes in closed form and its bound, for many k, m, M (every Mi at the reduced set)."""
    p = params
    frac = p.decay_frac
    one = 1 << frac
    bound = p.hsum_max
    if params is om.REDUCED:
        ks = range(1, p.rise_max + 1)
        ms = range(0, p.flat_max + 1)
        all_decays = np.arange(0, p.decay_all_ones + 1, dtype=np.int64)
    else:
        ks = sorted({1, 2, 3, 16, p.rise_max - 1, p.rise_max}
                    | {int(v) for v in rng.integers(1, p.rise_max + 1, 4)})
        ms = sorted({0, 1, 2, p.flat_max - 1, p.flat_max}
                    | {int(v) for v in rng.integers(0, p.flat_max + 1, 3)})
        all_decays = np.array(sorted({0, 1, 2, one - 1, one, one + 1, 255 * one, p.decay_all_ones}
                                     | {int(v) for v in rng.integers(0, p.decay_all_ones + 1,
                                                                     40)}),
                              dtype=np.int64)
    recursion_checked = 0
    formula_checked = 0
    for k in ks:
        for m in ms:
            l = k + m
            # Vectorized over every decay word: taps as rows.
            j = np.arange(k + l, dtype=np.int64)
            base = np.where(j < k, one * (j + 1),
                            np.where(j < l, one * k,
                                     np.where(j < k + l - 1, one * (k + l - 1 - j), 0)))
            sign = np.where(j < k, 1, np.where(j < l, 0, -1))
            taps = base[None, :] + sign[None, :] * all_decays[:, None]
            sums = taps.sum(axis=1)
            check(bool(np.all(sums == one * k * l)), f"sum h != k l at k {k} m {m}")
            magnitudes = np.abs(taps).sum(axis=1)
            decay_values = all_decays / one
            q = np.minimum(np.floor(decay_values), k - 1)
            formula = (k * l + (q + 1) * (2 * decay_values - q)) * one
            check(bool(np.all(np.abs(magnitudes - formula) < 1e-6)),
                  f"sum abs(h) formula at k {k} m {m}")
            high = decay_values >= k - 1
            check(bool(np.all(np.abs(magnitudes[high]
                                     - k * (2 * decay_values[high] + m + 1) * one) < 1e-6)),
                  f"sum abs(h) = k (2M + m + 1) at k {k} m {m}")
            check(bool(np.all(magnitudes <= bound)), f"sum abs(h) above HSUM_MAX at k {k} m {m}")
            slopes = np.diff(magnitudes) / np.diff(all_decays)
            check(bool(np.all(slopes >= 2 - 1e-9)),
                  f"sum abs(h) grows with M with slope below 2 at k {k} m {m}")
            formula_checked += len(all_decays)
            # The recursion's impulse response on a subset of decay words.
            chosen = [int(v) for v in all_decays[[0, -1]]]
            chosen += [int(v) for v in rng.choice(all_decays, size=min(6, len(all_decays)),
                                                  replace=False)]
            for decay in chosen:
                working = om.WorkingSet(k=k, m=m, decay=decay)
                response = om.filter_words(p, working, [1] + [0] * (k + l + 3))
                table = impulse_response(k, m, decay, frac)
                check(response == table + [0] * 4,
                      f"recursion impulse response at k {k} m {m} Mi {decay}: "
                      f"{response[:6]}... vs table {table[:6]}...")
                check(table[-1] == -decay and len(table) == 2 * k + m,
                      f"length and last tap at k {k} m {m}")
                recursion_checked += 1
    # The bound is reached at the largest settings.
    top = impulse_response(p.rise_max, p.flat_max, p.decay_all_ones, frac)
    check(sum(abs(tap) for tap in top) == bound, "HSUM_MAX is sum abs(h) at the largest settings")
    return formula_checked, recursion_checked


def worst_case_input(params, taps, negative):
    """Full scale with the sign of each tap (or the opposite), in time order so that the last
    sample sees x(n - j) against h(j)."""
    p = params
    high, low = (p.data_min, p.data_max) if negative else (p.data_max, p.data_min)
    return [high if tap > 0 else low for tap in reversed(taps)]


def check_worst_case(params):
    """The worst-case input drives abs(S) to the bound, beyond S_W - 1 bits, exactly, through
    the cycle model and its modular words; p, d and a reach their bounds; R stays in R_W."""
    p = params
    name = set_name(params)
    frac = p.decay_frac
    taps = impulse_response(p.rise_max, p.flat_max, p.decay_all_ones, frac)
    working = om.WorkingSet(k=p.rise_max, m=p.flat_max, decay=p.decay_all_ones)
    results = []
    for negative in (False, True):
        samples = worst_case_input(p, taps, negative)
        words = om.filter_words(p, working, samples)
        exact = sum(tap * x for tap, x in zip(reversed(taps), samples))
        check(words[-1] == exact, f"{name}: worst-case S word {words[-1]} vs exact {exact}")
        results.append(exact)
        narrow = om.filter_words(p, working, samples, s_w=p.s_w - 1)
        check(narrow[-1] != exact, f"{name}: S_W - 1 bits do not wrap on the worst case")
        conv = np.convolve(np.array(samples, dtype=np.float64),
                           impulse_response_float(p.rise_max, p.flat_max, p.m_max))
        check(conv[len(samples) - 1] * (1 << frac) == float(exact),
              f"{name}: float64 convolution not exact at the worst case")
    worst = max(abs(value) for value in results)
    log2 = math.log2(worst)
    check(abs(log2 - SPEC_WORST_LOG2[name]) < 0.0015 and worst >= 1 << (p.s_w - 2)
          and worst < 1 << (p.s_w - 1),
          f"{name}: worst-case abs(S) = 2^{log2:.4f}, the specification says "
          f"2^{SPEC_WORST_LOG2[name]}")
    # The same through the cycle model, negative orientation (the larger).
    samples = worst_case_input(p, taps, True)
    lines = [{"rst_n": 0}] * 3
    settings = {"rise": p.rise_max, "flat": p.flat_max, "decay": p.decay_all_ones,
                "trap_shift": SPEC_SAFE_SHIFT[name], "energy_shift": SPEC_SAFE_SHIFT[name],
                "peak_delay": 0}
    lines += [dict(settings)] * 2
    lines += [dict(settings, in_valid=1, in_data=x) for x in samples]
    lines += [dict(settings)] * 6
    outs, events, record = compare(p, lines, f"{name} worst case")
    last = record["trap"][-1]
    check(last["s"] == results[1] and not last["sat"]
          and abs(last["trap"]) < 1 << (p.data_w - 2),
          f"{name}: worst case through the cycle model: S {last['s']}, trap {last['trap']}")
    # p: k taps +1 and k taps -1.
    k, l = p.rise_max, p.rise_max + p.flat_max
    samples = [p.data_min] * k + [0] * (l - k) + [p.data_max] * k
    accum = om.Accumulators(p)
    history = []
    p_extreme = 0
    for n, x in enumerate(samples):
        history.append(x)
        value = (x - (history[n - k] if n >= k else 0)
                 - (history[n - l] if n >= l else 0) + (history[n - k - l] if n >= k + l else 0))
        p_extreme = max(p_extreme, abs(accum.add_p(value)))
    check(p_extreme == k * ((1 << p.data_w) - 1) and p_extreme >= 1 << (p.p_w - 2),
          f"{name}: abs(p) reaches {p_extreme}, the bound is {k * ((1 << p.data_w) - 1)}")
    # d and a at their bounds: x(n) and x(n-k-l) high, x(n-k) and x(n-l) low.
    d_bound = (1 << (p.data_w + 1)) - 2
    for m in (0, 3):
        kk = 2
        ll = kk + m
        seq = [0] * (kk + ll + 1)
        seq[0] = p.data_max
        seq[kk + ll] = p.data_max
        seq[ll] = p.data_min
        seq[kk] = p.data_min
        n = kk + ll
        a_n = seq[n] - seq[n - kk]
        d = a_n - (seq[n - ll] - seq[n - ll - kk])
        check(d == d_bound and abs(a_n) == (1 << p.data_w) - 1,
              f"{name}: d bound {d} vs {d_bound} at m {m}")
    r_bound = p.r_max
    check(r_bound < 1 << (p.r_w - 1) and r_bound >= 1 << (p.r_w - 2),
          f"{name}: R bound {r_bound} in R_W {p.r_w}")
    return log2


def check_modular(params, rng):
    """Modular accumulation: long random full-scale inputs at the true widths equal the exact
    convolution; narrowed accumulators equal it modulo 2^W (the cascaded integrator-comb
    argument), for random settings."""
    p = params
    runs = 6
    length = 6000 if params is om.REDUCED else 3000
    for run in range(runs):
        k = int(rng.integers(1, p.rise_max + 1))
        m = int(rng.integers(0, p.flat_max + 1))
        l = k + m
        decay = int(rng.choice([0, p.decay_all_ones, int(rng.integers(0, p.decay_all_ones + 1))]))
        working = om.WorkingSet(k=k, m=m, decay=decay)
        samples = [int(v) for v in rng.choice([p.data_min, p.data_max], size=length)]
        if run % 2:
            samples = [int(v) for v in rng.integers(p.data_min, p.data_max + 1, size=length)]
        exact = np.convolve(np.array(samples, dtype=np.int64),
                            np.array(impulse_response(k, m, decay, p.decay_frac),
                                     dtype=np.int64))[:length]
        p_taps = np.zeros(k + l, dtype=np.int64)
        p_taps[:k] = 1
        p_taps[l:l + k] = -1
        p_exact = np.convolve(np.array(samples, dtype=np.int64), p_taps)[:length]
        words, p_words = om.filter_words(p, working, samples, with_p=True)
        check(words == [int(v) for v in exact], f"long run {run}: S words differ from exact")
        check(p_words == [int(v) for v in p_exact], f"long run {run}: p words differ from exact")
        # S narrowed (p at its width, so R is exact modulo 2^W); p narrowed on its own.
        narrow_s = p.s_w - 7
        narrow_p = max(p.p_w - 4, 2)
        narrow = om.filter_words(p, working, samples, s_w=narrow_s)
        check(narrow == [om.to_signed(int(v), narrow_s) for v in exact],
              f"long run {run}: S narrowed to {narrow_s} bits not exact modulo 2^{narrow_s}")
        _, narrow_words = om.filter_words(p, working, samples, p_w=narrow_p, with_p=True)
        check(narrow_words == [om.to_signed(int(v), narrow_p) for v in p_exact],
              f"long run {run}: p narrowed to {narrow_p} bits not exact modulo 2^{narrow_p}")
    return runs


def check_scale(params, rng):
    """The scale against exact rational rounding, every shift, the half-LSB boundaries, the
    range ends of S, and the specification's statements on SHIFT_MAX and the safe shift."""
    p = params
    frac = p.decay_frac
    s_low, s_high = -(1 << (p.s_w - 1)), (1 << (p.s_w - 1)) - 1
    count = 0
    for width in (p.data_w, p.energy_w):
        for shift in range(p.shift_max + 1):
            total = frac + shift
            words = {s_low, s_high, 0, 1, -1}
            for value in (0, 1, -1, 2, -3, (1 << (width - 1)) - 1, -(1 << (width - 1))):
                half = (2 * value + 1) << total >> 1 if total else value
                words |= {half - 1, half, half + 1}
            words |= {int(v) for v in rng.integers(s_low, s_high + 1, 20)}
            for word in words:
                if not s_low <= word <= s_high:
                    continue
                out, sat = om.scale(p, word, shift, width)
                exact = math.floor(Fraction(word, 1 << total) + Fraction(1, 2))
                low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
                want = min(max(exact, low), high)
                check(out == want and sat == int(exact < low or exact > high),
                      f"scale S {word} shift {shift} width {width}: {out} {sat} vs {want}")
                count += 1
        # At SHIFT_MAX every output is -1, 0 or 1; beyond it (T = S_W) only 0.
        for word in (s_low, s_high, 0, 1 << (p.s_w - 2), -(1 << (p.s_w - 2)) - 1):
            out, _ = om.scale(p, word, p.shift_max, width)
            check(out in (-1, 0, 1), f"scale at SHIFT_MAX gives {out}")
            beyond, _ = om.scale(p, word, p.shift_max + 1, width)
            check(beyond == 0, f"scale beyond SHIFT_MAX gives {beyond}")
    # The safe shift: the largest abs(S) stays below 2^(DATA_W-2) after the shift.
    safe = SPEC_SAFE_SHIFT[set_name(params)]
    check(safe == clog2_ratio(p.hsum_max, 1 << frac) + 1,
          f"safe shift {safe} vs clog2(HSUM_MAX / 2^DECAY_FRAC) + 1")
    largest = p.hsum_max << (p.data_w - 1)
    for word in (largest, -largest):
        out, sat = om.scale(p, word, safe, p.data_w)
        check(not sat and abs(out) <= 1 << (p.data_w - 2), f"safe shift {safe}: {out}")
    out, sat = om.scale(p, largest, safe - 2, p.data_w)
    check(sat, "two below the safe shift the worst case saturates")
    # Round half up, both signs: 2.5 -> 3, -2.5 -> -2.
    check(om.scale(p, 5 << (frac + 1) >> 1, 1, p.data_w)[0] == 3
          and om.scale(p, -(5 << (frac + 1) >> 1), 1, p.data_w)[0] == -2, "round half up")
    return count


def clog2_ratio(numerator, denominator):
    """clog2 of a rational, as the specification writes clog2(HSUM_MAX / 2^DECAY_FRAC)."""
    value = Fraction(numerator, denominator)
    bits = 0
    while Fraction(1 << bits) < value:
        bits += 1
    return bits


def check_flat_top_theory(params):
    """The Flat top section in float64: an exact exponential with M matched gives
    A (M + 1) g(n - n0), no tail; M = 0 gives g; a step with M = 0 the running sum of g reaching
    A k l at n0 + k + l - 2; a step with M > 0 gives A (M g + cumsum g)."""
    for k, m, j in ((4, 2, 3), (16, 8, 4), (8, 0, 6), (1, 0, 2), (32, 5, 8)):
        decay = 2 ** j - 1
        a = 1 - 2.0 ** -j
        check(abs(a / (1 - a) - decay) < 1e-9, "M = a / (1 - a)")
        length = 3 * (2 * k + m) + 10
        x = np.array([0.0] * 5 + [1000.0 * a ** n for n in range(length)])
        s = np.convolve(x, impulse_response_float(k, m, float(decay)))[:len(x)]
        g = np.convolve(np.ones(k), np.ones(k + m))
        want = np.zeros(len(x))
        want[5:5 + len(g)] = 1000.0 * (decay + 1) * g
        check(bool(np.allclose(s, want, atol=1e-6 * 1000 * (decay + 1))),
              f"exponential with M matched at k {k} m {m} M {decay}")
        flat = s[5 + k - 1:5 + k + m]
        check(len(flat) == m + 1 and bool(np.allclose(flat, 1000.0 * (decay + 1) * k)),
              f"flat top of m + 1 samples at k {k} m {m}")
    for k, m, decay in ((3, 2, 0.0), (5, 0, 0.0), (4, 3, 7.5)):
        g = np.convolve(np.ones(k), np.ones(k + m))
        length = 2 * (2 * k + m) + 5
        step = np.array([0.0] * 3 + [10.0] * length)
        s = np.convolve(step, impulse_response_float(k, m, decay))[:len(step)]
        cumulative = np.concatenate([np.zeros(3), np.cumsum(np.concatenate(
            [g, np.zeros(len(step) - 3 - len(g))]))])
        g_padded = np.concatenate([np.zeros(3), g, np.zeros(len(step) - 3 - len(g))])
        want = 10.0 * (decay * g_padded + cumulative)
        check(bool(np.allclose(s, want)), f"step response at k {k} m {m} M {decay}")
        if decay == 0.0:
            reach = 3 + k + (k + m) - 2
            check(abs(s[reach] - 10.0 * k * (k + m)) < 1e-9
                  and abs(s[reach - 1] - 10.0 * k * (k + m)) > 1e-9,
                  f"step with M = 0 reaches A k l at n0 + k + l - 2 (k {k} m {m})")
    # M = 0, k = 1, m = 0: the identity.
    check(impulse_response(1, 0, 0, 0) == [1, 0], "identity at k 1 m 0 M 0")


# ---------------------------------------------------------------------------------------------
# The specification's cycle tables.


def settings_pins(rise=1, flat=0, decay=0, trap_shift=0, energy_shift=0, peak_delay=0):
    return {"rise": rise, "flat": flat, "decay": decay, "trap_shift": trap_shift,
            "energy_shift": energy_shift, "peak_delay": peak_delay}


def check_delay_line_table():
    """Line 1 with k = 3 after a capture, DEPTH 8 (the reduced set)."""
    params = om.REDUCED
    settings = settings_pins(rise=3)
    lines = [{"rst_n": 0}] * 3 + [dict(settings)] * 2
    lines += [dict(settings, in_valid=1, in_data=10 + n) for n in range(10)]
    lines += [dict(settings)] * 6
    block = om.Block(params)
    trace = []
    for line in lines:
        block.step(line)
        if block.events["line1"] is not None:
            trace.append(block.events["line1"])
    want_partner = [0, 0, 0, 10, 11, 12, 13, 14, 15, 16]
    want_source = ["zero"] * 3 + ["ram"] * 7
    want_write = [0, 1, 2, 3, 4, 5, 6, 7, 0, 1]
    want_read = [None, None, 0, 1, 2, 3, 4, 5, 6, 7]
    got = [(entry[1], entry[2], entry[3], entry[4]) for entry in trace]
    check(got == list(zip(want_partner, want_source, want_write, want_read)),
          f"delay line table: {got}")
    compare(params, lines, "delay line table")
    # Delay 1 comes from the bypass register and never reads the RAM; delay DEPTH reads the
    # address after the write.
    for rise, expect in ((1, "bypass"), (params.line1_depth, "ram")):
        settings = settings_pins(rise=rise)
        lines = [{"rst_n": 0}] * 3 + [dict(settings, in_valid=1, in_data=n % 100) for n in
                                      range(3 * params.line1_depth)]
        block = om.Block(params)
        sources = set()
        reads = set()
        for line in lines:
            block.step(line)
            entry = block.events["line1"]
            if entry is not None:
                sources.add(entry[2])
                if entry[4] is not None:
                    reads.add((entry[4] - entry[3]) % params.line1_depth)
        check(sources == {"zero", expect}, f"delay {rise}: partners from {sources}")
        check(reads == (set() if rise == 1 else {(1 - rise) % params.line1_depth}),
              f"delay {rise}: read offsets {reads}")
        compare(params, lines, f"delay line {rise}")


def check_peak_table(params):
    """peak_delay = 3; triggers on samples 2 (captured), 4 (pile-up) and 6 (captured); a gap in
    cycle 5. Cycle 0 of the table is the first clock out of reset."""
    settings = settings_pins(peak_delay=3)
    lines = [{"rst_n": 0}] * 3 + [dict(settings)] * 2
    base = len(lines)
    valid = [1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1, 1, 1, 1, 1]
    trig = [0, 0, 1, 0, 1, 0, 0, 1, 0, 0, 0, 0, 0, 0, 0]
    sample = 0
    for cycle in range(15):
        line = dict(settings, in_valid=valid[cycle], in_trig=trig[cycle])
        if valid[cycle]:
            line["in_data"] = sample
            sample += 1
        lines.append(line)
    lines += [dict(settings)] * 6
    block = om.Block(params)
    rows = []
    for line in lines:
        rows.append((block.step(line), block.peak.state(), block.events))
    outs = [row[0] for row in rows[base:base + 15]]
    # The state during cycle c is the state after the step of cycle c - 1.
    pending = [rows[base + c - 1][1] for c in range(15)]
    want_pending = [0] * 6 + [3, 2, 1, 1, 0, 3, 2, 1, 0]
    want_mark = [0] * 8 + [1, 1] + [0] * 5
    check([state[1] if state[0] else 0 for state in pending] == want_pending,
          f"peak table pending {[state[1] if state[0] else 0 for state in pending]}")
    check([state[2] if state[0] else 0 for state in pending] == want_mark, "peak table mark")
    want_valid = [0, 0, 0, 0, 1, 1, 1, 1, 1, 0, 1, 1, 1, 1, 1]
    want_data = [None] * 4 + [0, 1, 2, 3, 4, 4, 5, 6, 7, 8, 9]
    check([out["trap_valid"] for out in outs] == want_valid, "peak table trap_valid")
    check(all(want is None or out["trap_data"] == want for out, want in zip(outs, want_data)),
          f"peak table trap_data {[out['trap_data'] for out in outs]}")
    want_energy_valid = [0] * 10 + [1, 0, 0, 0, 1]
    want_energy = [0] * 10 + [5, 5, 5, 5, 9]
    want_pileup = [0] * 10 + [1, 1, 1, 1, 0]
    check([out["energy_valid"] for out in outs] == want_energy_valid, "peak table energy_valid")
    check([out["energy"] for out in outs] == want_energy,
          f"peak table energy {[out['energy'] for out in outs]}")
    check([out["energy_pileup"] for out in outs] == want_pileup, "peak table energy_pileup")
    compare(params, lines, "peak table")


def check_gap_table(params):
    """The valid-gaps table: y0, y1, ... the outputs of x0, x1, ... (identity settings)."""
    settings = settings_pins()
    lines = [{"rst_n": 0}] * 3 + [dict(settings)] * 2
    base = len(lines)
    valid = [1, 0, 0, 1, 1, 0, 1, 0, 0, 0, 0]
    data = iter([7, -3, 5, 9])
    for cycle in range(11):
        line = dict(settings, in_valid=valid[cycle])
        if valid[cycle]:
            line["in_data"] = next(data)
        lines.append(line)
    outs, _, _ = compare(params, lines, "gap table")
    outs = outs[base:]
    check([out["trap_valid"] for out in outs] == [0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1],
          "gap table trap_valid")
    check([out["trap_data"] for out in outs][4:] == [7, 7, 7, -3, 5, 5, 9],
          f"gap table trap_data {[out['trap_data'] for out in outs]}")


def check_flush_table(params):
    """Flush in cycle t: the samples of t-2, t-1 and t dropped, settings of cycle t captured
    (clamp visible t+2), x(0) from cycle t+1 out in t+5; a pending capture and an energy sample
    in flight dropped; outputs held."""
    settings = settings_pins(peak_delay=4)
    lines = [{"rst_n": 0}] * 3 + [dict(settings)] * 2
    for n in range(20):
        lines.append(dict(settings, in_valid=1, in_data=n, in_trig=int(n == 14)))
    flush = len(lines)
    over = settings_pins(rise=0, peak_delay=0)
    lines.append(dict(over, in_valid=1, in_data=100, in_trig=1, flush=1))
    for n in range(12):
        lines.append(dict(settings, in_valid=1, in_data=101 + n, in_trig=int(n == 0)))
    outs, events, record = compare(params, lines, "flush table")
    valid = [outs[flush + offset]["trap_valid"] for offset in range(7)]
    # Samples of t-3 (17) out at t+1; t-2, t-1, t dropped; x(0) of cycle t+1 at t+5.
    check(valid == [1, 1, 0, 0, 0, 1, 1], f"flush table trap_valid {valid}")
    check(outs[flush + 1]["trap_data"] == 17 and outs[flush + 4]["trap_data"] == 17
          and outs[flush + 5]["trap_data"] == 101,
          f"flush table data {[outs[flush + o]['trap_data'] for o in range(7)]}")
    check([outs[flush + offset]["config_error"] for offset in range(3)] == [0, 0, 1],
          "flush table config_error")
    # The trigger on 14 (pending, energy sample 18 in flight) is dropped; the trigger on x(0)
    # with peak_delay 0 from the flush cycle's pins gives an event on x(0).
    check(len(record["energy"]) == 1 and record["energy"][0]["cycle"] == flush + 5,
          f"flush table energy events {record['energy']}")
    check(sum(event["pending_dropped"] for event in events) == 1, "flush drops the pending")
    check(record["dropped"] == [flush - 2, flush - 1] and record["discarded"] == [flush],
          f"flush table dropped {record['dropped']} discarded {record['discarded']}")


def check_reset_table(params):
    """rst_n high at edges r and r+1 (from cycle r-1): outputs 0 up to r+1, the pins of r+1
    captured, config_error from r+3, trap_valid and the earliest energy event in r+5."""
    over = settings_pins(rise=params.rise_max + 1, peak_delay=0)
    lines = [{"rst_n": 0}] * 3
    for n in range(12):
        lines.append(dict(over, in_valid=1, in_data=n + 1, in_trig=1))
    r = 3 + 1
    outs, _, record = compare(params, lines, "reset table")
    check(all(not any(out.values()) for out in outs[:r + 2]), "reset table: outputs 0 to r+1")
    errors = [out["config_error"] for out in outs]
    check(errors.index(1) == r + 3, f"reset table: config_error from {errors.index(1)}, r = {r}")
    first = next(cycle for cycle, out in enumerate(outs) if out["trap_valid"])
    first_energy = next(cycle for cycle, out in enumerate(outs) if out["energy_valid"])
    check(first == r + 5 and first_energy == r + 5,
          f"reset table: first trap_valid {first}, energy {first_energy}")
    check(record["epochs"][0].capture_cycle == r + 1 and record["epochs"][0].k == params.rise_max
          and record["unclocked"] == [3, 4], f"reset table: capture {record['epochs'][0]}")
    # A flush in cycle r+1: one capture from those pins, the sample of r+1 discarded, x(0) from
    # cycle r+2, out in r+6.
    lines = [{"rst_n": 0}] * 3 + [dict(over)] * 2
    lines.append(dict(over, flush=1, in_valid=1, in_data=5, in_trig=1))
    lines += [dict(settings_pins(), in_valid=1, in_data=n + 6) for n in range(8)]
    outs, _, record = compare(params, lines, "flush at release")
    first = next(cycle for cycle, out in enumerate(outs) if out["trap_valid"])
    check(first == r + 6 and outs[first]["trap_data"] == 6 and record["discarded"] == [r + 1]
          and len(record["epochs"]) == 1 and outs[r + 3]["config_error"] == 1,
          f"flush at release: first output {first}, epochs {len(record['epochs'])}")


def check_reset_pulse_table(params):
    """A pulse of rst_n inside cycle k, high at every edge, with a capture pending: every output
    0 from cycle k; rst_n high at edges k+1 and k+2 (r = k+1), so the pins of k+2 are captured,
    config_error is high from k+4, trap_valid and the earliest energy event come in k+6; the
    capture pending at the pulse gives no event."""
    base = settings_pins(peak_delay=5)
    over = settings_pins(rise=params.rise_max + 1, peak_delay=0)
    lines = [{"rst_n": 0}] * 3 + [dict(base)] * 2
    for n in range(8):
        lines.append(dict(base, in_valid=1, in_data=n + 1, in_trig=int(n == 4)))
    k = len(lines)
    lines.append(dict(over, rst_n=0, rst_pulse=1, in_valid=1, in_data=9, in_trig=1))
    for n in range(12):
        lines.append(dict(over, in_valid=1, in_data=n + 10, in_trig=1))
    outs, _, record = compare(params, lines, "reset pulse table")
    check(all(not any(out.values()) for out in outs[k:k + 3]),
          "reset pulse table: outputs 0 from k to k+2")
    errors = [out["config_error"] for out in outs[k:]]
    first = next(cycle for cycle in range(k, len(outs)) if outs[cycle]["trap_valid"])
    first_energy = next(cycle for cycle in range(k, len(outs)) if outs[cycle]["energy_valid"])
    check(errors.index(1) == 4 and first == k + 6 and first_energy == k + 6,
          f"reset pulse table: pulse in {k}, config_error from {k + errors.index(1)}, first "
          f"trap_valid {first}, energy {first_energy}")
    check(record["epochs"][-1].capture_cycle == k + 2 and record["unclocked"] == [k, k + 1]
          and all(event["trigger_cycle"] > k for event in record["energy"]),
          f"reset pulse table: capture {record['epochs'][-1].capture_cycle}, unregistered "
          f"{record['unclocked']}")


def check_status_table(params):
    """trig_orphan and config_error for pins of cycle t visible from t+2; status_clear of cycle
    t clears what came before and keeps what the pins of t cause, a flush in it too."""
    settings = settings_pins()
    lines = [{"rst_n": 0}] * 3 + [dict(settings)] * 4
    t = len(lines)
    lines += [dict(settings, in_trig=1)] + [dict(settings)] * 4
    lines += [dict(settings, in_trig=1, status_clear=1)] + [dict(settings)] * 4
    lines += [dict(settings, status_clear=1)] + [dict(settings)] * 3
    lines += [dict(settings, in_trig=1)] + [dict(settings, status_clear=1)] + [dict(settings)] * 3
    lines += [dict(settings_pins(flat=params.flat_max + 1), flush=1, status_clear=1, in_trig=1)]
    lines += [dict(settings)] * 3
    outs, _, _ = compare(params, lines, "status table")
    orphan = [out["trig_orphan"] for out in outs[t:]]
    want = ([0, 0, 1, 1, 1] + [1, 1, 1, 1, 1] + [1, 1, 0, 0] + [0, 0, 1, 0, 0]
            + [0, 0, 1, 1])
    check(orphan == want, f"status table trig_orphan {orphan}")
    config = [out["config_error"] for out in outs[t:]]
    check(config[-4:] == [0, 0, 1, 1], f"status table config_error {config[-4:]}")


# ---------------------------------------------------------------------------------------------
# Random sessions.


def random_session(params, rng, cycles):
    p = params
    widths = om.pin_widths(p)

    def random_settings():
        def pick(name, legal_max):
            if rng.random() < 0.15:
                return int(rng.integers(0, 1 << widths[name]))
            return int(rng.integers(0, legal_max + 1))
        return {"rise": max(pick("rise", p.rise_max), 0), "flat": pick("flat", p.flat_max),
                "decay": int(rng.choice([0, p.decay_all_ones,
                                         int(rng.integers(0, p.decay_all_ones + 1)),
                                         int(rng.integers(0, 64 << p.decay_frac))])),
                "trap_shift": pick("trap_shift", p.shift_max),
                "energy_shift": pick("energy_shift", p.shift_max),
                "peak_delay": int(rng.integers(0, 3 * p.rise_max + 4)) if rng.random() < 0.8
                else pick("peak_delay", p.peak_max)}

    settings = random_settings()
    lines = [dict(settings, rst_n=0)] * 3
    valid_rate = 0.9
    trig_rate = 0.05
    while len(lines) < cycles:
        choice = rng.random()
        if choice < 0.05:
            valid_rate = float(rng.choice([0.2, 0.7, 1.0]))
        elif choice < 0.1:
            trig_rate = float(rng.choice([0.0, 0.02, 0.2, 0.8]))
        elif choice < 0.15:
            settings = random_settings()
            lines.append(dict(settings, flush=1, in_valid=int(rng.random() < 0.5),
                              in_data=int(rng.integers(p.data_min, p.data_max + 1)),
                              in_trig=int(rng.random() < 0.5)))
        elif choice < 0.17:
            lines += [dict(settings, rst_n=0)] * int(rng.integers(1, 3))
        elif choice < 0.2:
            lines.append(dict(settings, status_clear=1, in_trig=int(rng.random() < 0.5),
                              in_valid=int(rng.random() < 0.5)))
        else:
            for _ in range(int(rng.integers(1, 80))):
                lines.append(dict(settings, in_valid=int(rng.random() < valid_rate),
                                  in_data=int(rng.integers(p.data_min, p.data_max + 1)),
                                  in_trig=int(rng.random() < trig_rate)))
    return lines


def main():
    rng = np.random.default_rng(5151)
    figures = []
    for params in (om.DEFAULT, om.REDUCED):
        name = set_name(params)
        check_widths(params)
        formulas, recursions = check_impulse_response(params, rng)
        log2 = check_worst_case(params)
        runs = check_modular(params, rng)
        scales = check_scale(params, rng)
        check_peak_table(params)
        check_gap_table(params)
        check_flush_table(params)
        check_reset_table(params)
        check_reset_pulse_table(params)
        check_status_table(params)
        sessions = 5
        for session in range(sessions):
            lines = random_session(params, rng, 2500)
            compare(params, lines, f"{name} random session {session}")
        figures.append(f"{name}: sum h and sum abs(h) for {formulas} (k, m, Mi), recursion "
                       f"impulse response for {recursions}, worst case abs(S) = 2^{log2:.4f}, "
                       f"{runs} long modular runs, {scales} scalings, {sessions} random "
                       f"sessions")
    check_delay_line_table()
    check_flat_top_theory(om.DEFAULT)
    for line in figures:
        print(line)
    if FAILURES:
        print(f"check_model: {len(FAILURES)} failures")
        return 1
    print("PASS trapezoid-model: cycle model equals the closed-form convolution reading on "
          "every output every cycle; widths, worst cases, modular accumulation, scaling and the "
          "cycle tables as specified")
    return 0


if __name__ == "__main__":
    sys.exit(main())
