"""opah_cfd model checks: the cycle model against an independent reading of doc/cfd.rst at sample
and event level (each pulse searched for its arming, crossing or miss; plain integer division for
the quotient; the float64 linear interpolation of the same two samples), the accounting of
samples, arms, crossings and misses, the specification's examples and cycle tables, and the walk
of the named settings. Exits non-zero on failure."""

import math
import sys

import numpy as np

import opah_cfd_model as om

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
    pins["arm_threshold"] = om.to_signed(pins["arm_threshold"], params.data_w)
    return pins


# ---------------------------------------------------------------------------------------------
# The CR-RC^4 pulse of the walk study: peaking time 8 samples, peak 1.


PEAKING = 8.0


def crrc4(t):
    """h(t) = (t/8)^4 e^(4 - t/2) for t > 0, else 0; its peak is 1 at t = 8."""
    if t <= 0.0:
        return 0.0
    return (t / PEAKING) ** 4 * math.exp(4.0 - t / 2.0)


def pulse_samples(params, amplitude, phase, length, negative=False):
    """x(j) = round(A h(j - phase)), j = 0 .. length-1, clipped to DATA_W, negated for a
    negative pulse: the pulse starts `phase` of a sample after its sample 0."""
    values = []
    for index in range(length):
        value = math.floor(amplitude * crrc4(index - phase) + 0.5)
        if negative:
            value = -value
        values.append(max(params.data_min, min(params.data_max, value)))
    return values


# ---------------------------------------------------------------------------------------------
# Independent reading of the specification.
#
# The pins are cut into epochs (clocks out of reset) and each epoch into segments at its captures
# (the first clock and every flush clock). A segment's valid samples are judged with the settings
# captured at its start, from a zero delay register and a WAIT state; each pulse is found by
# search: the first sample below L re-arms, the next at or above thr arms, the crossing is the
# first of the next W samples with c(n-1) > 0 >= c(n), else the W-th is a miss. What the pins
# show follows from the pins cycle of each sample by the fixed latencies.


def active_cycles(lines):
    """Cycles in which the block is out of reset: rst_n high in it and the two cycles before. A
    reset pulse inside a cycle leaves rst_n high at the edge that ends it, the synchronizer's
    first."""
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


def epochs_of(active):
    """Runs of active cycles as (first, last)."""
    runs = []
    start = None
    for cycle, flag in enumerate(active):
        if flag and start is None:
            start = cycle
        if not flag and start is not None:
            runs.append((start, cycle - 1))
            start = None
    if start is not None:
        runs.append((start, len(active) - 1))
    return runs


def settings_of(params, pins):
    """The captured set from the pins of one clock: (D, k, neg, thr, L, W, clamped)."""
    delay = pins["cfd_delay"]
    window = pins["cross_window"]
    clamped = int(delay < 1 or delay > params.delay_max or window < 1
                  or window > params.window_max)
    delay = 1 if delay < 1 else min(delay, params.delay_max)
    window = 1 if window < 1 else min(window, params.window_max)
    return {"D": delay, "k": pins["cfd_fraction"], "neg": pins["cfd_negative"],
            "thr": pins["arm_threshold"], "L": pins["arm_threshold"] - pins["arm_hysteresis"],
            "W": window, "clamped": clamped}


def corrected(params, value, negative):
    if negative:
        return params.data_max if value == params.data_min else -value
    return value


def float_fraction(params, settings, xs, index):
    """The float64 linear interpolation between samples index-1 and index of a segment: the
    fraction c(n-1) / (c(n-1) - c(n)) with c = f x'(n) - x'(n-D) in float64, f = k / 2^FW."""
    fraction = np.float64(settings["k"]) / np.float64(1 << params.fraction_w)

    def c_float(position):
        delayed = xs[position - settings["D"]] if position >= settings["D"] else 0
        return fraction * np.float64(xs[position]) - np.float64(delayed)

    before = c_float(index - 1)
    now = c_float(index)
    return float(before / (before - now))


def judge_segment(params, settings, xs):
    """Sample-level reading of one segment: xs the polarity-corrected samples in order.

    Returns (cs, arms, crossings, misses, armed_at_end) with sample indices; a crossing is
    (index, a, c(n), quotient)."""
    D, k, W = settings["D"], settings["k"], settings["W"]
    cs = [k * xs[index] - (1 << params.fraction_w) * (xs[index - D] if index >= D else 0)
          for index in range(len(xs))]
    arms, crossings, misses = [], [], []
    count = len(xs)
    rearm_from = 0
    armed_at_end = False
    while True:
        ready = next((index for index in range(rearm_from, count)
                      if xs[index] < settings["L"]), None)
        if ready is None:
            break
        arm = next((index for index in range(ready + 1, count)
                    if xs[index] >= settings["thr"]), None)
        if arm is None:
            break
        arms.append(arm)
        found = next((index for index in range(arm + 1, min(arm + W, count - 1) + 1)
                      if cs[index - 1] > 0 >= cs[index]), None)
        if found is not None:
            a, c_now = cs[found - 1], cs[found]
            quotient = (a * (1 << params.fine_w)) // (a - c_now)
            crossings.append((found, a, c_now, quotient))
            rearm_from = found + 1
        elif arm + W <= count - 1:
            misses.append(arm + W)
            rearm_from = arm + W + 1
        else:
            armed_at_end = True
            break
    return cs, arms, crossings, misses, armed_at_end


def sticky_at(cycle, sets, clears):
    """A sticky flag in `cycle`: set at the visible cycles `sets`, cleared at `clears`, a set in
    the clearing cycle wins."""
    last_set = max((time for time in sets if time <= cycle), default=None)
    last_clear = max((time for time in clears if time <= cycle), default=None)
    return int(last_set is not None and (last_clear is None or last_set >= last_clear))


def golden(params, lines):
    """Expected outputs per cycle and the sample-level record of a pin sequence."""
    p = params
    lines = [full_pins(p, line) for line in lines]
    if lines and lines[0]["rst_n"]:
        raise ValueError("a pin sequence starts in reset")
    active = active_cycles(lines)
    zero = {name: 0 for name in om.OUTPUT_PINS}
    outputs = [dict(zero) for _ in lines]
    record = {"epochs": 0, "judged": [], "flushed": [], "unclocked": [], "cut": [], "arms": [],
              "crossings": [], "misses": [], "armed_flushed": [], "armed_cut": [],
              "captures": [], "config_sets": 0}
    record["unclocked"] = [cycle for cycle, pins in enumerate(lines)
                           if pins["in_valid"] and not active[cycle]]
    for first, last in epochs_of(active):
        record["epochs"] += 1
        stamps = {}
        time = 0
        for cycle in range(first, last + 1):
            stamps[cycle] = time
            time = 0 if lines[cycle]["time_clear"] else (time + 1) % (1 << p.time_w)
        # Segments at the captures.
        segments = []
        for cycle in range(first, last + 1):
            pins = lines[cycle]
            if cycle == first or pins["flush"]:
                segments.append({"capture": cycle, "settings": settings_of(p, pins),
                                 "pins": [], "flush_end": None})
                if len(segments) > 1:
                    segments[-2]["flush_end"] = cycle
                record["captures"].append(cycle)
            if pins["in_valid"]:
                if pins["flush"]:
                    record["flushed"].append(cycle)
                elif cycle + 2 <= last:
                    segments[-1]["pins"].append(cycle)
                else:
                    record["cut"].append(cycle)
        trig_at, event_at, miss_at, config_at = [], [], [], []
        for segment in segments:
            settings = segment["settings"]
            if settings["clamped"] and segment["capture"] + 2 <= last:
                config_at.append(segment["capture"] + 2)
            cycles = segment["pins"]
            xs = [corrected(p, lines[cycle]["in_data"], settings["neg"]) for cycle in cycles]
            record["judged"].extend(cycles)
            cs, arms, crossings, misses, armed_at_end = judge_segment(p, settings, xs)
            record["arms"].extend(cycles[index] for index in arms)
            for index, a, c_now, quotient in crossings:
                pin, before = cycles[index], cycles[index - 1]
                if c_now == 0:
                    coarse, fine, named = stamps[pin], 0, 1
                else:
                    coarse, fine, named = stamps[before], quotient, 0
                if not 0 <= fine < p.fine_one or (quotient == p.fine_one) != (c_now == 0):
                    raise AssertionError(f"quotient {quotient} for a = {a}, c(n) = {c_now}")
                crossing = {"pin_cycle": pin, "prev_pin_cycle": before, "a": a, "c": c_now,
                            "quotient": quotient, "coarse": coarse, "fine": fine,
                            "gap": int(pin - before > 1), "named": named,
                            "x": xs[index], "x_prev": xs[index - 1],
                            "ref_fraction": float_fraction(p, settings, xs, index),
                            "trig_cycle": None, "event_cycle": None}
                if pin + p.trig_latency <= last:
                    crossing["trig_cycle"] = pin + p.trig_latency
                    trig_at.append(crossing["trig_cycle"])
                if pin + p.trig_latency + p.time_latency <= last:
                    crossing["event_cycle"] = pin + p.trig_latency + p.time_latency
                    event_at.append(crossing)
                record["crossings"].append(crossing)
            for index in misses:
                record["misses"].append(cycles[index])
                if cycles[index] + 3 <= last:
                    miss_at.append(cycles[index] + 3)
            if armed_at_end:
                end = segment["flush_end"]
                if end is not None and end + 2 <= last:
                    record["armed_flushed"].append(cycles[arms[-1]])
                else:
                    record["armed_cut"].append(cycles[arms[-1]])
        clears = [cycle for cycle in range(first, last + 1) if lines[cycle]["status_clear"]]
        config_clear = [cycle + 2 for cycle in clears]
        missed_clear = [cycle + 3 for cycle in clears]
        record["config_sets"] += len(config_at)
        trig_set = set(trig_at)
        events = {crossing["event_cycle"]: crossing for crossing in event_at}
        held = (0, 0, 0)
        for cycle in range(first, last + 1):
            out = outputs[cycle]
            out["cfd_trig"] = int(cycle in trig_set)
            if cycle in events:
                crossing = events[cycle]
                held = (crossing["coarse"], crossing["fine"], crossing["gap"])
                out["time_valid"] = 1
            out["time_coarse"], out["time_fine"], out["time_gap"] = held
            out["config_error"] = sticky_at(cycle, config_at, config_clear)
            out["cfd_missed"] = sticky_at(cycle, miss_at, missed_clear)
            since = max((time for time in missed_clear if time <= cycle), default=first)
            count = sum(1 for time in miss_at if since <= time <= cycle)
            out["missed_count"] = min(count, p.missed_max)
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


def fine_error(params, crossing, fine):
    """float64 interpolation minus the block's time, in LSB of time_fine, for the sample the
    coarse stamp names."""
    return (crossing["ref_fraction"] - crossing["named"]) * params.fine_one - fine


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
    full = [full_pins(params, line) for line in lines]
    # The model's own record of what each clock did, against the sample-level reading.
    arms = [event["arm"] for event in events if event["arm"] is not None]
    misses = [event["miss"] for event in events if event["miss"] is not None]
    crossings = [event["crossing"] for event in events if event["crossing"] is not None]
    judged = [event["judged"]["pin_cycle"] for event in events if event["judged"] is not None]
    flushed_armed = sum(1 for event in events if event["flush_state"] == om.ARMED)
    check(arms == record["arms"], f"{label}: arms {len(arms)} vs {len(record['arms'])}")
    check(misses == record["misses"], f"{label}: misses {misses[:5]} vs {record['misses'][:5]}")
    check(judged == record["judged"], f"{label}: {len(judged)} samples judged vs "
          f"{len(record['judged'])}")
    check(flushed_armed == len(record["armed_flushed"]),
          f"{label}: {flushed_armed} armed pulses flushed vs {len(record['armed_flushed'])}")
    check(len(crossings) == len(record["crossings"])
          and all(have["pin_cycle"] == want["pin_cycle"]
                  and have["prev_pin_cycle"] == want["prev_pin_cycle"]
                  and (have["a"], have["c"], have["coarse"], have["gap"])
                  == (want["a"], want["c"], want["coarse"], want["gap"])
                  for have, want in zip(crossings, record["crossings"])),
          f"{label}: model crossings differ from the reading")
    # Every valid sample on the pins in exactly one class.
    valid = sum(1 for pins in full if pins["in_valid"])
    classes = (len(record["judged"]) + len(record["flushed"]) + len(record["unclocked"])
               + len(record["cut"]))
    check(classes == valid, f"{label}: {valid} valid samples, accounted {classes}")
    # Every arm ends in a crossing, a miss, a flush or a reset (or the end of the pins).
    ends = (len(record["crossings"]) + len(record["misses"]) + len(record["armed_flushed"])
            + len(record["armed_cut"]))
    check(ends == len(record["arms"]), f"{label}: {len(record['arms'])} arms, {ends} ends")
    # Every cfd_trig on the pins has its time event FINE_W clocks later unless a reset cut it,
    # and the float64 interpolation is within 1 LSB of every event.
    trigs = [cycle for cycle, out in enumerate(outs) if out["cfd_trig"]]
    times = [cycle for cycle, out in enumerate(outs) if out["time_valid"]]
    seen = [crossing for crossing in record["crossings"] if crossing["trig_cycle"] is not None]
    out_events = [crossing for crossing in record["crossings"]
                  if crossing["event_cycle"] is not None]
    check(trigs == [crossing["trig_cycle"] for crossing in seen]
          and times == [crossing["event_cycle"] for crossing in out_events],
          f"{label}: cfd_trig and time_valid cycles differ from the crossings")
    for cycle in trigs:
        check(cycle + 1 >= len(outs) or not outs[cycle + 1]["cfd_trig"],
              f"{label}: cfd_trig two clocks running at {cycle}")
    for crossing, cycle in zip(out_events, times):
        out = outs[cycle]
        error = fine_error(params, crossing, out["time_fine"])
        if not check(-1e-9 <= error < 1.0 + 1e-9,
                     f"{label}: event at {cycle}: fine {out['time_fine']}, float64 "
                     f"{crossing['ref_fraction']:.9f}, error {error:.6f} LSB"):
            break


# ---------------------------------------------------------------------------------------------
# Pin sequences for the directed checks and random sessions.


NAMED = {"cfd_delay": 3, "cfd_fraction": 128, "cfd_negative": 0, "arm_threshold": 400,
         "arm_hysteresis": 200, "cross_window": 16}


class Lines:
    def __init__(self, params, **settings):
        self.params = params
        self.static = dict(settings)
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
            self.cycle(in_valid=0, **pins)

    def samples(self, values, **pins):
        return [self.cycle(in_valid=1, in_data=value, **pins) for value in values]


def named_settings(params):
    """The named settings scaled to a parameter set: D 3, f 0.5, thr 400, hyst 200, W 16 (at
    most WINDOW_MAX), amplitudes scaled by 2^(DATA_W - 16)."""
    scale = 2.0 ** (params.data_w - 16)
    return {"cfd_delay": min(3, params.delay_max), "cfd_fraction": params.fraction_one // 2,
            "cfd_negative": 0, "arm_threshold": max(1, round(400 * scale)),
            "arm_hysteresis": max(1, round(200 * scale)),
            "cross_window": min(16, params.window_max)}


class Stimulus(Lines):
    """Random pins: pulses of random amplitude, phase and polarity on noise, random in_valid
    density, flush, reset, time_clear, status_clear and settings (out of range too)."""

    def __init__(self, params, rng):
        super().__init__(params, **named_settings(params))
        self.rng = rng
        self.valid_rate = 1.0

    def random_settings(self):
        p = self.params
        rng = self.rng
        self.static = {
            "cfd_delay": int(rng.integers(0, 1 << p.delay_pin_w)),
            "cfd_fraction": int(rng.integers(0, p.fraction_one)),
            "cfd_negative": int(rng.integers(0, 2)),
            "arm_threshold": int(rng.integers(p.data_min // 4, p.data_max // 2)),
            "arm_hysteresis": int(rng.integers(0, p.data_max // 4)),
            "cross_window": int(rng.integers(0, 1 << p.window_pin_w)) if rng.random() < 0.3
            else int(np.exp(rng.uniform(0.0, np.log(p.window_max)))),
        }

    def sample(self, value, **pins):
        while self.valid_rate < 1.0 and self.rng.random() > self.valid_rate:
            self.cycle(in_valid=0, in_data=int(self.rng.integers(self.params.data_min,
                                                                 self.params.data_max + 1)))
        return self.cycle(in_valid=1, in_data=value, **pins)

    def pulse(self, negative=None):
        p = self.params
        rng = self.rng
        if negative is None:
            negative = bool(self.static["cfd_negative"])
        amplitude = float(rng.uniform(0.02, 1.3)) * p.data_max
        noise = max(1, p.data_max >> 12)
        for value in pulse_samples(p, amplitude, float(rng.random()), int(rng.integers(12, 40)),
                                   negative):
            value += int(rng.integers(-noise, noise + 1))
            self.sample(max(p.data_min, min(p.data_max, value)))


def random_session(params, rng, cycles):
    stim = Stimulus(params, rng)
    stim.reset(3)
    while len(stim.lines) < cycles:
        choice = rng.random()
        if choice < 0.08:
            stim.valid_rate = float(rng.choice([0.4, 0.8, 1.0, 1.0]))
        elif choice < 0.12:
            stim.cycle(flush=1, in_valid=int(rng.random() < 0.5), in_data=0)
        elif choice < 0.14:
            stim.reset(int(rng.integers(1, 4)))
        elif choice < 0.18:
            stim.cycle(status_clear=1, in_valid=1, in_data=0)
        elif choice < 0.20:
            stim.cycle(time_clear=1, in_valid=1, in_data=0)
        elif choice < 0.26:
            if rng.random() < 0.5:
                stim.random_settings()
            else:
                stim.static = named_settings(params)
                stim.static["cfd_negative"] = int(rng.integers(0, 2))
        elif choice < 0.30:
            # Hand-made close crossings with D = 1, f = 0.5.
            for _ in range(int(rng.integers(1, 6))):
                high = int(rng.integers(params.data_max // 2, params.data_max + 1))
                stim.sample(0)
                stim.sample(high)
                stim.sample(int(rng.integers(params.data_min, high)))
        else:
            stim.pulse()
    return stim.lines


# ---------------------------------------------------------------------------------------------
# Directed checks: the specification's figures and tables.


def check_params():
    d, r = om.DEFAULT, om.REDUCED
    table = {"delay_pin_w": (7, 4), "window_pin_w": (9, 5), "window_cnt_w": (8, 4),
             "level_w": (18, 10), "c_w": (25, 13), "den_w": (25, 13), "rem_w": (26, 14),
             "booth_digits": (5, 3), "tree_rows": (8, 6), "trig_latency": (3, 3),
             "time_latency": (10, 4)}
    for name, (default, reduced) in table.items():
        check(getattr(d, name) == default and getattr(r, name) == reduced,
              f"derived constant {name}: {getattr(d, name)}, {getattr(r, name)}")
    check((d.c_min, d.c_max) == (-16744192, 16744193) and (r.c_min, r.c_max) == (-3952, 3953),
          f"c range {d.c_min} .. {d.c_max}, reduced {r.c_min} .. {r.c_max}")


def check_widths(params):
    """c never wraps: its extremes over the corners of x'(n), x'(n-D) and k are the
    specification's and fit C_W bits; the largest divisor fits DEN_W; the re-arm level needs
    LEVEL_W = DATA_W + 2 bits (DATA_W + 1 is not enough)."""
    p = params
    values = [k * now - (delayed << p.fraction_w) for k in (0, p.fraction_one - 1)
              for now in (p.data_min, p.data_max) for delayed in (p.data_min, p.data_max)]
    check(min(values) == p.c_min and max(values) == p.c_max, f"{p}: c extremes")
    half = 1 << (p.c_w - 1)
    check(-half <= p.c_min and p.c_max < half, f"{p}: c outside C_W bits")
    check(p.c_max - p.c_min < (1 << p.den_w), f"{p}: largest divisor outside DEN_W bits")
    # L = thr - hyst reaches -2^(DATA_W-1) - (2^DATA_W - 1): below -2^DATA_W, the lowest value
    # of DATA_W + 1 signed bits, and inside LEVEL_W = DATA_W + 2.
    lowest = p.data_min - ((1 << p.data_w) - 1)
    check(lowest < -(1 << p.data_w) and lowest >= -(1 << (p.level_w - 1))
          and p.data_max < (1 << (p.level_w - 1)), f"{p}: re-arm level range")


def check_divider():
    """The non-restoring recurrence against plain integer division: every legal pair at small
    widths, random and range-end pairs at the default and reduced sets, the specification's
    stage table."""
    for data_w, fraction_w, fine_ws in ((4, 1, range(1, 17)), (5, 2, (4, 6, 10))):
        for fine_w in fine_ws:
            p = om.Params(data_w=data_w, fraction_w=fraction_w, fine_w=fine_w, delay_max=4,
                          window_max=15)
            bad = 0
            for a in range(1, p.c_max + 1):
                for c_now in range(p.c_min, 1):
                    fine, _ = om.divide(p, a, c_now)
                    want = ((a << fine_w) // (a - c_now)) % p.fine_one
                    bad += fine != want
            check(bad == 0, f"divider DATA_W {data_w} FRACTION_W {fraction_w} FINE_W {fine_w}: "
                  f"{bad} pairs wrong")
    rng = np.random.default_rng(7)
    for p in (om.DEFAULT, om.REDUCED):
        ends_a = [1, 2, p.c_max - 1, p.c_max]
        ends_c = [0, -1, p.c_min + 1, p.c_min]
        pairs = [(a, c) for a in ends_a for c in ends_c]
        pairs += [(int(rng.integers(1, p.c_max + 1)), int(rng.integers(p.c_min, 1)))
                  for _ in range(4000)]
        pairs += [(int(rng.integers(1, 300)), int(rng.integers(-300, 1))) for _ in range(2000)]
        bad = [(a, c) for a, c in pairs
               if om.divide(p, a, c)[0] != ((a << p.fine_w) // (a - c)) % p.fine_one]
        check(not bad, f"divider {p}: pairs {bad[:3]} wrong")
    fine, stages = om.divide(om.DEFAULT, 80384, -124672)
    table = [(-124672, 0), (-44288, 0), (116480, 1), (27904, 1), (-149248, 0), (-93440, 0),
             (18176, 1), (-168704, 0), (-132352, 0), (-59648, 0), (85760, 1)]
    check(stages == table and fine == 401 == 0b0110010001,
          f"divider stage table: {stages}, fine {fine}")
    # c(n) = 0: r_0 = 0, every later r_j = -d, every bit 0.
    fine, stages = om.divide(om.DEFAULT, 1000, 0)
    check(fine == 0 and stages[0] == (0, 1) and all(r == -1000 and q == 0 for r, q in stages[1:]),
          f"divider with c(n) = 0: {stages}")


def overview_pulse():
    return pulse_samples(om.DEFAULT, 4000.0, 0.3, 24, False)


def check_overview():
    """The Overview's worked example: amplitude 4000, start 0.3 after sample 2 (sample 0 is
    the pulse's sample at t = -2.3), D 3, k 128, thr 400, hyst 200, W 16."""
    p = om.DEFAULT
    xs = [0, 0] + overview_pulse()[:22]   # the pulse's sample 0 is index 2: start 2.3
    table = {3: (9, 0, 1152), 4: (190, 0, 24320), 5: (735, 0, 94080), 6: (1571, 9, 198784),
             7: (2481, 190, 268928), 8: (3256, 735, 228608), 9: (3770, 1571, 80384),
             10: (3988, 2481, -124672)}
    settings = settings_of(p, full_pins(p, NAMED))
    cs, arms, crossings, misses, _ = judge_segment(p, settings, xs)
    for n, (x_now, x_delayed, c_now) in table.items():
        check((xs[n], xs[n - 3], cs[n]) == (x_now, x_delayed, c_now),
              f"overview row {n}: {(xs[n], xs[n - 3], cs[n])}")
    check(arms[:1] == [5] and crossings[:1] == [(10, 80384, -124672, 401)] and not misses,
          f"overview: arms {arms}, crossings {crossings}")
    frac = float_fraction(p, settings, xs, 10)
    check(f"{9 + 401 / 1024:.4f}" == "9.3916" and f"{9 + frac:.4f}" == "9.3920",
          f"overview times {9 + 401 / 1024:.4f}, float64 {9 + frac:.4f}")
    check(xs[11:13] == [3943, 3695] and 128 * xs[11] - 256 * xs[8] == -328832,
          f"overview samples 11, 12: {xs[11:13]}")
    return xs


def check_timing_table():
    """The timing table of the example: sample n on the pins in cycle n, T(n) = n, READY at the
    start; cfd_trig in cycle 13, time event in 23 (coarse 9, fine 401, gap 0)."""
    p = om.DEFAULT
    xs = check_overview()
    seq = Lines(p, **NAMED)
    seq.reset(3)
    seq.idle(2)
    seq.samples([0] * 6)
    base = len(seq.lines) + 1          # table cycle 0; time_clear in base - 1 gives T(base) = 0
    seq.cycle(in_valid=1, in_data=0, time_clear=1)
    seq.samples(xs + [0] * 20)
    block = om.Block(p)
    outs = []
    trace = []
    for line in seq.lines:
        outs.append(block.step(line))
        trace.append(block.events)
    compare(p, seq.lines, "timing table", (outs, trace))
    rows = {5: (3, om.READY, None, 1152), 6: (4, om.READY, None, 24320),
            7: (5, om.READY, None, 94080),
            8: (6, om.ARMED, 0, 198784), 9: (7, om.ARMED, 1, 268928),
            10: (8, om.ARMED, 2, 228608), 11: (9, om.ARMED, 3, 80384),
            12: (10, om.ARMED, 4, -124672), 13: (11, om.WAIT, None, -328832)}
    for cycle, (sample, state, window_m, c_now) in rows.items():
        judged = trace[base + cycle]["judged"]
        have = (judged["pin_cycle"] - base, judged["state"],
                judged["m"] if state == om.ARMED else None, judged["c"])
        check(have == (sample, state, window_m, c_now), f"timing table cycle {cycle}: {have}")
    check(trace[base + 7]["arm"] == base + 5 and trace[base + 12]["crossing"]["coarse"] == 9,
          "timing table: arming in cycle 7, coarse T(9) chosen in cycle 12")
    trigs = [cycle - base for cycle, out in enumerate(outs) if out["cfd_trig"]]
    times = [cycle - base for cycle, out in enumerate(outs) if out["time_valid"]]
    event = outs[base + 23]
    check(trigs == [13] and times == [23] and (event["time_coarse"], event["time_fine"],
                                               event["time_gap"]) == (9, 401, 0),
          f"timing table: cfd_trig {trigs}, time_valid {times}, event {event}")


def check_reset_table(params):
    """rst_n high at edges r and r+1: the settings of cycle r+1 captured (config_error from r+3
    when they clamp); a sample below L in r+1, the arming sample in r+2, the crossing in r+3:
    cfd_trig in r+6, the time event in r+6+FINE_W with coarse T(r+2) = 1, or T(r+3) = 2 when
    c(n) = 0. The same after a reset pulse inside cycle r-1 that no edge sees, amid samples: every
    output 0 from that cycle to r+2."""
    p = params
    high = min(1000, p.data_max)
    threshold = high // 2
    for pulse in (0, 1):
        for samples, coarse in (([0, high, high // 10], 1), ([0, threshold, 2 * threshold], 2)):
            seq = Lines(p, cfd_delay=0, cfd_fraction=p.fraction_one // 2,
                        arm_threshold=threshold, arm_hysteresis=high // 5, cross_window=4)
            seq.reset(3)
            start = 0
            if pulse:
                seq.idle(2)
                seq.samples([0] * 8)
                start = seq.cycle(rst_n=0, rst_n_pulse=1, in_valid=1, in_data=0)
            else:
                seq.idle(1)
            r = len(seq.lines)
            seq.idle(1)
            seq.samples(samples + [0] * 30)
            outs, _, _ = compare(p, seq.lines, f"reset table {coarse}, pulse {pulse}")
            trigs = [cycle for cycle, out in enumerate(outs) if out["cfd_trig"]]
            times = [cycle for cycle, out in enumerate(outs) if out["time_valid"]]
            errors = [out["config_error"] for out in outs[start:]]
            check(trigs == [r + 6] and times == [r + 6 + p.fine_w]
                  and outs[times[0]]["time_coarse"] == coarse
                  and outs[times[0]]["time_fine"] == (0 if coarse == 2
                                                      else outs[times[0]]["time_fine"])
                  and 1 in errors and start + errors.index(1) == r + 3
                  and not any(any(out.values()) for out in outs[start:r + 3]),
                  f"reset table {p}, pulse {pulse}: cfd_trig {trigs}, time_valid {times}, "
                  f"config_error from {start + errors.index(1) if 1 in errors else None}")


def check_flush_table(params):
    """flush in cycle t: the sample of t discarded, the pins of t captured (config_error from
    t+2), the sample of t-1 judged with the old set (its crossing gives cfd_trig in t+2), the
    sample of t+1 the first after the capture, x'(n-D) = 0 until D samples entered."""
    p = params
    high = min(1000, p.data_max)
    seq = Lines(p, cfd_delay=1, cfd_fraction=p.fraction_one // 2, arm_threshold=high // 2,
                arm_hysteresis=high // 5, cross_window=4)
    seq.reset(3)
    seq.idle(2)
    seq.samples([0] * 4 + [0, high])
    seq.samples([high // 10])
    t = seq.cycle(in_valid=1, in_data=high, flush=1, cfd_delay=0, cfd_fraction=p.fraction_one - 1)
    seq.static["cfd_fraction"] = 0      # not captured: no effect
    seq.samples([0, high, high // 10] + [0] * 20)
    block = om.Block(p)
    outs, trace = [], []
    for line in seq.lines:
        outs.append(block.step(line))
        trace.append(block.events)
    compare(p, seq.lines, "flush table", (outs, trace))
    trigs = [cycle - t for cycle, out in enumerate(outs) if out["cfd_trig"]]
    errors = [outs[t + offset]["config_error"] for offset in range(3)]
    first = trace[t + 3]["judged"]
    check(trigs[:1] == [2] and errors == [0, 0, 1] and trace[t + 2]["judged"] is None
          and first["pin_cycle"] == t + 1 and first["x_delayed"] == 0 and first["state"] == om.WAIT
          and trace[t]["flush_sample"] == t,
          f"flush table {p}: cfd_trig at t+{trigs}, config_error {errors}, first {first}")
    # The new set has k all ones: a = k x'(t+2) with x'(t+1) = 0 ahead of it.
    crossing = next(event["crossing"] for event in trace[t + 3:] if event["crossing"])
    check(crossing["pin_cycle"] == t + 3 and crossing["a"] == (p.fraction_one - 1) * high,
          f"flush table {p}: crossing after the flush {crossing}")


def check_status_table(params):
    """config_error for pins of cycle t from t+2; cfd_missed and missed_count from t+3; a
    status_clear with the pins of the causing cycle keeps the flag and reads 1."""
    p = params
    high = min(1000, p.data_max)
    seq = Lines(p, cfd_delay=1, cfd_fraction=0, arm_threshold=high // 2, arm_hysteresis=0,
                cross_window=1)
    seq.reset(3)
    seq.idle(2)
    seq.samples([0, high])
    miss = seq.cycle(in_valid=1, in_data=high)          # f = 0: c < 0 at once, W = 1: missed
    seq.samples([0, high])
    again = seq.cycle(in_valid=1, in_data=high, status_clear=1)
    seq.samples([0] * 4)
    clamp = seq.cycle(in_valid=0, flush=1, status_clear=1, cross_window=0)
    seq.idle(3, cross_window=0)
    later = seq.cycle(in_valid=0, status_clear=1, cross_window=0)
    seq.idle(6, cross_window=0)
    outs, _, _ = compare(p, seq.lines, "status table")
    missed = [(outs[miss + offset]["cfd_missed"], outs[miss + offset]["missed_count"])
              for offset in range(2, 5)]
    kept = [(outs[again + offset]["cfd_missed"], outs[again + offset]["missed_count"])
            for offset in range(2, 5)]
    errors = [outs[clamp + offset]["config_error"] for offset in range(1, 4)]
    cleared = (outs[later + 1]["config_error"], outs[later + 2]["config_error"])
    # missed_count stops at all ones; a miss in the clearing slot reads 1.
    seq.samples([0] * 4)
    for _ in range(min(p.missed_max, 40) + 2):
        seq.samples([0, high, high])
    seq.samples([0, high])
    racing = seq.cycle(in_valid=1, in_data=high, status_clear=1)
    seq.samples([0] * 6)
    outs, _, _ = compare(p, seq.lines, "status table, saturation")
    top = outs[racing - 1]["missed_count"]
    check(top == min(p.missed_max, 41) and outs[racing + 3]["missed_count"] == 1,
          f"status table {p}: missed_count {top} before the racing clear, "
          f"{outs[racing + 3]['missed_count']} after it")
    check(missed == [(0, 0), (1, 1), (1, 1)] and kept == [(1, 1), (1, 1), (1, 1)]
          and errors == [0, 1, 1] and cleared == (1, 0),
          f"status table {p}: miss {missed}, clear racing a miss {kept}, clear racing a clamp "
          f"{errors}, clear later {cleared}")


def check_quotient_rule():
    """Q = 2^FINE_W only for c(n) = 0; the carry names sample n with fine 0; with c(n) < 0 the
    truncated quotient is below the float64 fraction by less than 1 LSB."""
    p = om.DEFAULT
    rng = np.random.default_rng(11)
    for _ in range(3000):
        a = int(rng.integers(1, p.c_max + 1))
        c_now = int(rng.integers(p.c_min, 1)) if rng.random() < 0.9 else 0
        quotient = (a << p.fine_w) // (a - c_now)
        check((quotient == p.fine_one) == (c_now == 0) and 0 <= quotient <= p.fine_one,
              f"quotient {quotient} for {a}, {c_now}")
        error = a / (a - c_now) * p.fine_one - quotient
        check(0 <= error < 1, f"truncation error {error} for {a}, {c_now}")


# ---------------------------------------------------------------------------------------------
# The walk study of the named settings, at sample level.


AMPLITUDES = [1600.0 * 20.0 ** (index / 8) for index in range(9)]


def continuous_crossing(delay, fraction):
    """The crossing tc of f h(t) - h(t-D) on the leading edge: bisection between D and the
    point where it turns negative."""
    def g(t):
        return fraction * crrc4(t) - crrc4(t - delay)
    low = float(delay) + 1e-9
    high = low
    while g(high) > 0:
        high += 0.01
    for _ in range(80):
        middle = (low + high) / 2
        if g(middle) > 0:
            low = middle
        else:
            high = middle
    return (low + high) / 2


def walk_study(params, phases, negative=False, settings=None):
    """Mean and spread of (t - t0) per amplitude for one phase set, pulses judged by the
    sample-level reading. Returns (walk, per-amplitude rows, margins)."""
    p = params
    settings = settings or settings_of(p, full_pins(p, dict(NAMED, cfd_negative=int(negative))))
    rows = []
    before_peak = []
    after_arm = []
    for amplitude in AMPLITUDES:
        deltas = []
        for phase in phases:
            xs = [corrected(p, value, settings["neg"])
                  for value in [0] * 4 + pulse_samples(p, amplitude, phase, 44, negative)]
            cs, arms, crossings, misses, _ = judge_segment(p, settings, xs)
            if not check(len(crossings) == 1 and not misses,
                         f"walk study: amplitude {amplitude:.0f} phase {phase:.3f}: {crossings}"):
                return None, rows, None
            index, _, c_now, quotient = crossings[0]
            named = index if c_now == 0 else index - 1
            time = named + (0 if c_now == 0 else quotient) / p.fine_one
            deltas.append(time - (4 + phase))
            before_peak.append(xs[index - 1] / amplitude)
            after_arm.append(index - arms[0])
        rows.append((amplitude, float(np.mean(deltas)), float(np.std(deltas)),
                     float(np.ptp(deltas))))
    means = [row[1] for row in rows]
    return max(means) - min(means), rows, (min(before_peak), min(after_arm), max(after_arm))


def check_walk():
    p = om.DEFAULT
    tc = continuous_crossing(3, 0.5)
    check(abs(tc - 7.11) < 0.006 and abs(crrc4(tc) - 0.973) < 0.0006,
          f"continuous crossing of D 3, f 0.5: tc {tc:.4f}, h(tc) {crrc4(tc):.4f}")
    study = {(1, 64): (2.66, 0.176), (1, 128): (3.88, 0.434), (2, 64): (4.45, 0.565),
             (2, 128): (5.80, 0.829), (3, 64): (5.84, 0.836), (3, 128): (7.11, 0.973),
             (4, 128): (8.16, 0.999), (6, 128): (9.95, 0.902)}
    for (delay, code), (want_tc, want_h) in study.items():
        have = continuous_crossing(delay, code / 256)
        check(abs(have - want_tc) < 0.006 and abs(crrc4(have) - want_h) < 0.0006,
              f"walk study row D {delay} k {code}: tc {have:.3f}, h(tc) {crrc4(have):.3f}")
    rng = np.random.default_rng(8)
    phases = [float(value) for value in rng.random(256)]
    figures = {}
    for negative in (False, True):
        walk, rows, margins = walk_study(p, phases, negative)
        if walk is None:
            return
        figures[negative] = (walk, rows)
        check(walk <= 0.05, f"walk {walk:.5f} sample over 1:20 (negative {negative})")
        check(margins[0] >= 0.875 and 4 <= margins[1] and margins[2] <= 6,
              f"walk study margins: sample before the crossing at {margins[0]:.3f} of the "
              f"peak, crossing {margins[1]} .. {margins[2]} samples after arming")
        jitter = max(row[2] for row in rows)
        check(abs(rows[0][1] - 7.11) < 0.05 and jitter < 0.01,
              f"walk study: mean t - t0 {rows[0][1]:.4f}, jitter rms {jitter:.4f}")
    walk, rows = figures[False]
    check(figures[True][0] == walk, "walk study: the negative polarity differs")
    print(f"walk study (256 phases, one set, D 3, f 0.5, thr 400): walk {walk:.5f} sample, "
          f"jitter rms {max(row[2] for row in rows):.4f}, p-p {max(row[3] for row in rows):.4f}, "
          f"mean t - t0 {rows[0][1]:.4f} .. {rows[-1][1]:.4f}")
    # 32 phases drawn anew per amplitude, the worst of 20 draws (the study's second column).
    worst = 0.0
    for _ in range(20):
        means = []
        for amplitude in AMPLITUDES:
            draw = [float(value) for value in rng.random(32)]
            settings = settings_of(p, full_pins(p, NAMED))
            deltas = []
            for phase in draw:
                xs = [0] * 4 + pulse_samples(p, amplitude, phase, 44)
                _, _, crossings, _, _ = judge_segment(p, settings, xs)
                index, _, c_now, quotient = crossings[0]
                named = index if c_now == 0 else index - 1
                deltas.append(named + (0 if c_now == 0 else quotient) / p.fine_one - 4 - phase)
            means.append(float(np.mean(deltas)))
        worst = max(worst, max(means) - min(means))
    print(f"walk study (32 phases per amplitude drawn anew, worst of 20): {worst:.4f} sample")
    check(worst <= 0.05, f"walk with 32 phases each {worst:.4f}")


def main():
    check_params()
    check_divider()
    check_quotient_rule()
    check_overview()
    check_timing_table()
    check_walk()
    for params in (om.DEFAULT, om.REDUCED):
        check_widths(params)
        check_reset_table(params)
        check_flush_table(params)
        check_status_table(params)
        rng = np.random.default_rng(5151 if params is om.DEFAULT else 5152)
        totals = [0, 0, 0, 0]
        for session in range(5):
            lines = random_session(params, rng, 3000)
            _, _, record = compare(params, lines, f"random session {session}")
            totals[0] += len(record["crossings"])
            totals[1] += len(record["misses"])
            totals[2] += len(record["armed_flushed"]) + len(record["armed_cut"])
            totals[3] += sum(crossing["c"] == 0 for crossing in record["crossings"])
        print(f"random sessions {params}: {totals[0]} crossings ({totals[3]} with c(n) = 0), "
              f"{totals[1]} misses, {totals[2]} armed pulses flushed or cut by reset")
    if FAILURES:
        print(f"check_model: {len(FAILURES)} failures")
        return 1
    print("PASS cfd-model: cycle model equals the sample-level reading on every output every "
          "cycle; divider, quotient rule, examples and cycle tables, walk within the target")
    return 0


if __name__ == "__main__":
    sys.exit(main())
