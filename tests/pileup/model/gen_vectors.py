"""opah_pileup top-level vector generator: plays each case of tests/pileup/cases through the
cycle model, checks it against the trigger-list reading in check_model.py, and writes
<case>.vec, <case>.trig and <case>.sum into the given folder (summary.txt on stdout).

usage: gen_vectors.py OUTDIR [--reduced] [--cases NAME ...] [--generics "WINDOW_MAX=15 ..."]
"""

import argparse
import importlib.util
import math
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_model  # noqa: E402
import opah_pileup_model as om  # noqa: E402

CASES = ("isolated", "pairs_pre", "pairs_post", "trains", "every_clock", "windows_zero",
         "windows_max", "veto_short", "veto_long", "saturation", "clear_race", "flush_mid",
         "reset_mid", "reset_pulse", "time_clear", "settings_range", "poisson_low",
         "poisson_mid", "poisson_high", "random", "dense_random")

# Idle clocks after the last trigger's window, so every decision reaches the pins.
DRAIN_MARGIN = om.DEFAULT.decision_lat + 2


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and a trigger source drive them, played through the model
    as they are written."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.block = om.Block(params)
        self.rows = []
        self.static = {name: 0 for name in om.SETTING_PINS}
        self.post_now = 0           # POST of the set the last restart captures
        self.poisson = None         # (p, PRE, POST) of a Poisson case

    # --- settings --------------------------------------------------------------------------

    def win(self, value):
        """A window given for the default set, at most WINDOW_MAX."""
        return min(value, self.params.window_max)

    def hold(self, value):
        """A hold-off given for the default set, at most HOLDOFF_MAX."""
        return min(value, self.params.holdoff_max)

    def settings(self, **pins):
        """The setting pins (captured only at reset release and on a flush)."""
        unknown = set(pins) - set(om.SETTING_PINS)
        if unknown:
            raise CaseError(f"unknown settings {sorted(unknown)}")
        self.static.update(pins)

    def windows(self, pre, post, holdoff=None):
        """Settings by value (each at most its maximum)."""
        self.settings(pre_window=self.win(pre), post_window=self.win(post))
        if holdoff is not None:
            self.settings(veto_holdoff=self.hold(holdoff))

    # --- pins ------------------------------------------------------------------------------

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        line.update(pins)
        if line["rst_n"] and self.block.sync_out and (line["flush"] or self.block.first_clock):
            # The pins of this clock are captured: a flush or the first registered clock.
            self.post_now = min(line["post_window"], self.params.window_max)
        outputs = self.block.step(line)
        self.rows.append((line, outputs, self.block.events))
        return outputs

    def reset(self, cycles=3, **pins):
        for _ in range(cycles):
            self.cycle(rst_n=0, **pins)

    def reset_pulse(self, **pins):
        """One cycle whose rst_n is low only between its two edges: the bench makes it a short
        pulse after the falling clock edge, which no rising edge sees."""
        self.cycle(rst_n=0, **{om.RESET_PULSE: 1}, **pins)

    def start(self, **settings):
        """Reset with these settings on the pins, then the two release clocks."""
        self.settings(**settings)
        self.reset(3)
        self.idle(2)

    def idle(self, cycles, **pins):
        for _ in range(cycles):
            self.cycle(**pins)

    def trig(self, **pins):
        return self.cycle(in_trig=1, **pins)

    def train(self, offsets, length=None, **pins):
        """Triggers at the given offsets from now; `length` clocks in all (default: up to the
        last trigger)."""
        length = max(offsets) + 1 if length is None else length
        marks = set(offsets)
        for offset in range(length):
            self.cycle(in_trig=int(offset in marks), **pins)

    def flush(self, **pins):
        self.cycle(flush=1, **pins)

    def capture(self, **settings):
        """New settings taken by a flush clock."""
        self.settings(**settings)
        self.flush()

    def drain(self, extra=0):
        """Idle until every trigger so far has its decision on the pins."""
        self.idle(self.post_now + DRAIN_MARGIN + extra)

    def bernoulli(self, cycles, rate, veto_rate=0.0, veto_len=(1, 8)):
        """A Poisson trigger train: a trigger with probability `rate` each clock; veto pulses
        starting with probability `veto_rate`, each of a random length in veto_len."""
        rng = self.rng
        veto_left = 0
        for _ in range(cycles):
            if veto_left == 0 and veto_rate and rng.random() < veto_rate:
                veto_left = int(rng.integers(veto_len[0], veto_len[1] + 1))
            self.cycle(in_trig=int(rng.random() < rate), veto=int(veto_left > 0))
            veto_left = max(0, veto_left - 1)

    def random_session(self, cycles, control=1.0):
        """Random operation until `cycles` clocks: settings in and out of range taken at
        flushes, trigger densities from sparse to every clock, veto pulses short and long, flush,
        reset, counters_clear, status_clear and time_clear."""
        p = self.params
        rng = self.rng

        def window():
            if rng.random() < 0.15:
                return int(rng.integers(0, 1 << p.window_pin_w))
            return int(rng.integers(0, min(p.window_max, 20) + 1))

        def new_settings():
            holdoff = int(rng.integers(0, 1 << p.holdoff_pin_w)) if rng.random() < 0.15 \
                else int(rng.integers(0, min(p.holdoff_max, 10) + 1))
            self.settings(pre_window=window(), post_window=window(), veto_holdoff=holdoff)

        new_settings()
        self.reset(3)
        rate = 0.1
        while len(self.rows) < cycles:
            choice = rng.random()
            base = 0.02 * control
            if choice < 0.05:
                rate = float(rng.choice([0.01, 0.05, 0.15, 0.4, 1.0]))
            elif choice < 0.05 + base:
                new_settings()
                for _ in range(int(rng.integers(1, 3))):
                    self.flush(in_trig=int(rng.random() < 0.5), veto=int(rng.random() < 0.2))
            elif choice < 0.05 + 1.5 * base:
                new_settings()
                self.reset(int(rng.integers(1, 4)))
            elif choice < 0.05 + 2.5 * base:
                self.cycle(counters_clear=1, in_trig=int(rng.random() < 0.5))
            elif choice < 0.05 + 3.5 * base:
                self.cycle(status_clear=1, flush=int(rng.random() < 0.5))
            elif choice < 0.05 + 4.5 * base:
                self.cycle(time_clear=1, in_trig=int(rng.random() < 0.5))
            elif choice < 0.10 + 4.5 * base:
                for _ in range(int(rng.integers(1, 16))):
                    self.cycle(veto=1, in_trig=int(rng.random() < rate))
            else:
                for _ in range(int(rng.integers(1, 30))):
                    self.cycle(in_trig=int(rng.random() < rate))
        self.drain()


# ---------------------------------------------------------------------------------------------
# Figures and output files.


def span(values):
    return f"{min(values)}..{max(values)}" if values else "none"


def fraction(numerator, denominator):
    return f"{numerator / denominator:.4f}" if denominator else "none"


def summarize(params, rec, record):
    """Figures of one case, from the reading's record and the model's pins."""
    p = params
    outs = [out for _, out, _ in rec.rows]
    triggers = record["triggers"]
    fates = check_model.fate_counts(record)
    if fates["P"]:
        raise CaseError(f"{fates['P']} triggers still pending at the end of the case")
    decided = [trigger for trigger in triggers if trigger["fate"] == "D"]
    valid_cycles = [cycle for cycle, out in enumerate(outs) if out["decision_valid"]]
    if len(valid_cycles) != len(decided):
        raise CaseError(f"{len(valid_cycles)} decisions on the pins for {len(decided)} "
                        "decided triggers")
    latency = [cycle - trigger["pin_cycle"] - trigger["POST"]
               for cycle, trigger in zip(valid_cycles, decided)]
    clocks = [cycle - trigger["pin_cycle"] for cycle, trigger in zip(valid_cycles, decided)]
    accepted = sum(trigger["accepted"] for trigger in decided)
    pileup = sum(trigger["pileup"] for trigger in decided)
    vetoed = sum(trigger["vetoed"] for trigger in decided)
    errors = [out["config_error"] for out in outs]
    saturated = [name for name in om.COUNTERS if any(out[name] == p.count_max for out in outs)]
    summary = {
        "cycles": len(rec.rows),
        "triggers": len(triggers),
        "decided": len(decided),
        "decisions": len(valid_cycles),
        "accepted": accepted,
        "pileup": pileup,
        "vetoed": vetoed,
        "dropped_flush": fates["F"],
        "dropped_reset": fates["R"],
        "live_clocks": record["live_clocks"],
        "real_clocks": record["real_clocks"],
        "accepted_fraction": fraction(accepted, len(decided)),
        "latency": span(latency),
        "latency_clocks": span(clocks),
        "pileup_pre_only": sum(1 for t in decided if t["pileup"] and t["pre_neighbours"]
                               and not t["post_neighbours"]),
        "pileup_post_only": sum(1 for t in decided if t["pileup"] and t["post_neighbours"]
                                and not t["pre_neighbours"]),
        "restarts": len(record["segments"]),
        "config_error_rises": sum(1 for left, right in zip(errors, errors[1:])
                                  if right and not left),
        "saturated": ",".join(saturated) if saturated else "none",
        "rst_pulses": pulse_cycles([line for line, _, _ in rec.rows]),
    }
    if rec.poisson is not None:
        rate, pre_w, post_w = rec.poisson
        summary["p"] = f"{rate:.4f}"
        summary["pre_window"] = pre_w
        summary["post_window"] = post_w
        summary["accepted_fraction_theory"] = f"{(1.0 - rate) ** (pre_w + post_w):.4f}"
        summary["accepted_fraction_poisson"] = f"{math.exp(-rate * (pre_w + post_w)):.4f}"
        summary["accepted_fraction_live"] = fraction(accepted, accepted + pileup)
        summary["dead_fraction"] = fraction(record["real_clocks"] - record["live_clocks"],
                                            record["real_clocks"])
    return summary


def pulse_cycles(lines):
    """The cycles of the case's reset pulses, joined by commas, or none; each between two cycles
    with rst_n high, as the bench's driver needs them."""
    pulses = [cycle for cycle, line in enumerate(lines) if line.get(om.RESET_PULSE, 0)]
    for cycle in pulses:
        if cycle == 0 or cycle + 1 >= len(lines) or not lines[cycle - 1]["rst_n"] \
                or not lines[cycle + 1]["rst_n"]:
            raise CaseError(f"the reset pulse of cycle {cycle} is not between two cycles with "
                            "rst_n high")
    return ",".join(str(cycle) for cycle in pulses) if pulses else "none"


COVER_POINTS = (
    "accepted", "pileup_pre_only", "pileup_post_only", "pileup_both", "vetoed_veto",
    "vetoed_holdoff", "vetoed_last_holdoff", "vetoed_with_pileup", "neighbour_vetoed",
    "decision_every_clock", "pre_on_edge", "pre_just_outside", "post_on_edge",
    "post_just_outside", "post_zero_decision", "post_max_decision", "pre_zero", "pre_max",
    "holdoff_zero_veto", "holdoff_max", "veto_in_holdoff", "flush_pending", "flush_holdoff",
    "flush_held", "flush_post_change", "reset_pending", "time_clear_pending",
    "counters_clear_decision", "counters_clear_dead", "status_clear_race", "clamp_pre",
    "clamp_post", "clamp_holdoff", "sat_real_time", "sat_live_time", "sat_trig_count",
    "sat_accepted", "sat_pileup", "sat_vetoed")


def cover_points(params, rec, record):
    """The specification's cover points that the case's pins reach, read from the model's
    events and the reading's trigger list (what the bench's cover properties will see)."""
    p = params
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    events = [event for _, _, event in rec.rows]
    hit = set()
    dead = record["dead"]
    triggers = record["triggers"]
    decided = [t for t in triggers if t["fate"] == "D"]
    for t in decided:
        pre, post = bool(t["pre_neighbours"]), bool(t["post_neighbours"])
        if t["accepted"]:
            hit.add("accepted")
        if t["pileup"]:
            hit.add({(True, False): "pileup_pre_only", (False, True): "pileup_post_only",
                     (True, True): "pileup_both"}[(pre, post)])
            neighbours = t["pre_neighbours"] + t["post_neighbours"]
            if all(dead[n] is not None for n in neighbours):
                hit.add("neighbour_vetoed")
        if t["vetoed"]:
            hit.add("vetoed_veto" if dead[t["pin_cycle"]] == "veto" else "vetoed_holdoff")
            if pre or post:
                hit.add("vetoed_with_pileup")
        if t["POST"] == 0:
            hit.add("post_zero_decision")
        if t["POST"] == p.window_max:
            hit.add("post_max_decision")
        if t["pre_neighbours"]:
            spacing = t["pin_cycle"] - t["pre_neighbours"][-1]
            if spacing == t["PRE"]:
                hit.add("pre_on_edge")
            if spacing == p.window_max:
                hit.add("pre_max")
        if t["post_neighbours"] and t["post_neighbours"][0] - t["pin_cycle"] == t["POST"] >= 1:
            hit.add("post_on_edge")
    for event in events:
        seen = event["inspected"]
        if seen and seen["trig"] and seen["dead"] and not lines[seen["pin_cycle"]]["veto"] \
                and seen["holdoff_before"] == 1:
            hit.add("vetoed_last_holdoff")
    # Spacings between consecutive triggers of one history.
    by_cycle = {t["pin_cycle"]: t for t in triggers}
    for segment in record["segments"]:
        history = segment["history"]
        for left, right in zip(history, history[1:]):
            gap = right - left
            if gap == by_cycle[right]["PRE"] + 1:
                hit.add("pre_just_outside")
            if gap == 1 and by_cycle[right]["PRE"] == 0:
                hit.add("pre_zero")
            if gap == by_cycle[left]["POST"] + 1:
                hit.add("post_just_outside")
    post_at = {t["decision_cycle"]: t["POST"] for t in decided}
    run = 0
    for cycle, out in enumerate(outs):
        run = run + 1 if out["decision_valid"] else 0
        if run and post_at[cycle] >= 1 and run >= post_at[cycle] + 2:
            hit.add("decision_every_clock")
    # The veto and its hold-off, flushes, resets and clears, from the pins and the model.
    work = None
    holdoff = 0
    previous_flush = False
    previous_post = None
    for cycle, (line, out, event) in enumerate(rec.rows):
        inspected = event["inspected"]
        if event["captured"] is not None:
            work, clamped = event["captured"]
        registered = event["active"]
        if inspected is not None:
            holdoff = inspected["holdoff_before"]
            pins = lines[inspected["pin_cycle"]]
            if pins["veto"] and holdoff > 0:
                hit.add("veto_in_holdoff")
            if pins["veto"] and work.holdoff == 0:
                hit.add("holdoff_zero_veto")
            if pins["veto"] and work.holdoff == p.holdoff_max:
                hit.add("holdoff_max")
            if inspected["restart"]:
                if holdoff > 0 and pins["flush"]:
                    hit.add("flush_holdoff")
                if previous_post is not None and work.post != previous_post:
                    hit.add("flush_post_change")
            previous_post = work.post
            if pins["counters_clear"]:
                if dead[inspected["pin_cycle"]] is not None:
                    hit.add("counters_clear_dead")
                after = inspected["pin_cycle"] + 3
                if after < len(outs) and outs[after]["decision_valid"] \
                        and lines[after]["rst_n"]:
                    hit.add("counters_clear_decision")
        if registered and line["flush"]:
            if previous_flush:
                hit.add("flush_held")
            previous_flush = True
        else:
            previous_flush = False
    for segment in record["segments"]:
        pins = lines[segment["start"]]
        if pins["pre_window"] > p.window_max:
            hit.add("clamp_pre")
        if pins["post_window"] > p.window_max:
            hit.add("clamp_post")
        if pins["veto_holdoff"] > p.holdoff_max:
            hit.add("clamp_holdoff")
        if segment["set"]["clamped"] and pins["status_clear"]:
            hit.add("status_clear_race")
    for t in triggers:
        if t["fate"] == "F" and not lines[t["pin_cycle"]]["flush"]:
            hit.add("flush_pending")
        if t["fate"] == "R":
            hit.add("reset_pending")
        if t["fate"] == "D" and any(lines[c]["time_clear"]
                                    for c in range(t["pin_cycle"], t["decision_cycle"])):
            hit.add("time_clear_pending")
    # A counter at all ones that counts again.
    names = {"real_time": "sat_real_time", "live_time": "sat_live_time",
             "trig_count": "sat_trig_count", "accepted_count": "sat_accepted",
             "pileup_count": "sat_pileup", "vetoed_count": "sat_vetoed"}
    for cycle in range(len(outs) - 1):
        nxt = outs[cycle + 1]
        if not lines[cycle + 1]["rst_n"]:
            continue
        for name, point in names.items():
            if outs[cycle][name] != p.count_max or nxt[name] != p.count_max:
                continue
            if name in ("real_time", "live_time"):
                counted = cycle + 1 - check_model.TIME_COUNT_LAT
                if counted >= 0 and counted in dead and (name == "real_time"
                                                         or dead[counted] is None):
                    hit.add(point)
            elif nxt["decision_valid"] and (
                    name == "trig_count"
                    or (name == "accepted_count" and not nxt["decision_pileup"]
                        and not nxt["decision_vetoed"])
                    or (name == "pileup_count" and nxt["decision_pileup"])
                    or (name == "vetoed_count" and nxt["decision_vetoed"])):
                hit.add(point)
    unknown = hit - set(COVER_POINTS)
    if unknown:
        raise CaseError(f"unknown cover points {sorted(unknown)}")
    return hit


def summary_line(name, summary):
    return f"SUMMARY {name} " + " ".join(f"{key}={value}" for key, value in summary.items())


def hex_field(value, width):
    return format(om.to_unsigned(int(value), width), "0%dx" % ((width + 3) // 4))


def header(handle, params, case, summary_text):
    handle.write(f"# generated by tests/pileup/model/gen_vectors.py from tests/pileup/cases/"
                 f"{case.NAME}.py (seed {case.SEED}); build output, not committed\n")
    handle.write(f"# {params}\n")
    handle.write(f"# {summary_text}\n")


def write_vec(path, params, case, rec, summary_text):
    inputs, outputs = om.pin_widths(params)
    with open(path, "w", encoding="ascii") as handle:
        header(handle, params, case, summary_text)
        handle.write("# " + " ".join(name for name, _ in inputs + outputs) + "\n")
        for line, out, _ in rec.rows:
            fields = [hex_field(line[name], width) for name, width in inputs]
            fields += [hex_field(out[name], width) for name, width in outputs]
            handle.write(" ".join(fields) + "\n")


def write_trig(path, params, case, record, summary_text):
    with open(path, "w", encoding="ascii") as handle:
        header(handle, params, case, summary_text)
        handle.write("# pins cycle (0 = the first clock line of the .vec), POST, fate "
                     "(D decided, F dropped by a flush, R dropped by a reset)\n")
        for trigger in record["triggers"]:
            handle.write(f"{trigger['pin_cycle']} {trigger['POST']} {trigger['fate']}\n")


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/pileup/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_pileup_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def play_case(name, params):
    """Build one case, check it against the reading; returns (case, recipe, summary, record)."""
    case = load_case(name)
    rec = Recipe(params, np.random.default_rng(case.SEED))
    case.build(rec, params)
    lines = [line for line, _, _ in rec.rows]
    failures = len(check_model.FAILURES)
    played = ([out for _, out, _ in rec.rows], [events for _, _, events in rec.rows])
    _, _, record = check_model.compare(params, lines, f"case {name}", played)
    if len(check_model.FAILURES) > failures:
        raise CaseError("; ".join(check_model.FAILURES[failures:failures + 3]))
    if len(rec.rows) > case.MAX_CYCLES:
        raise CaseError(f"{len(rec.rows)} cycles, the case's budget is {case.MAX_CYCLES}")
    summary = summarize(params, rec, record)
    hit = cover_points(params, rec, record)
    summary["covers"] = len(hit)
    check = getattr(case, "check", None)
    if check is not None:
        check(rec, params, summary, record)
    return case, rec, summary, record, hit


def main():
    parser = argparse.ArgumentParser(description="write the top-level vectors of every case")
    parser.add_argument("outdir")
    parser.add_argument("--reduced", action="store_true", help="the reduced parameter set")
    parser.add_argument("--cases", nargs="+", default=None, help="case names (default: all)")
    parser.add_argument("--generics", default=None,
                        help="the build's parameter set (NAME=VALUE ...), which must equal the "
                        "model's")
    args = parser.parse_args()
    params = om.REDUCED if args.reduced else om.DEFAULT
    if args.generics is not None:
        given = dict(item.split("=", 1) for item in args.generics.split())
        want = {name: str(value) for name, value in params.generics().items()}
        merged = dict(om.DEFAULT.generics(), **given)
        if {name: str(value) for name, value in merged.items()} != want:
            print(f"error: parameter set '{args.generics}' is not the model's {params}",
                  file=sys.stderr)
            return 1
    outdir = pathlib.Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    names = [name for item in args.cases for name in item.split(",")] if args.cases else list(CASES)
    failed = 0
    total_cycles = 0
    covered = set()
    for name in names:
        try:
            case, rec, summary, record, hit = play_case(name, params)
            covered |= hit
            text = summary_line(name, summary)
            write_vec(outdir / f"{name}.vec", params, case, rec, text)
            write_trig(outdir / f"{name}.trig", params, case, record, text)
            (outdir / f"{name}.sum").write_text(text + "\n", encoding="ascii")
            total_cycles += len(rec.rows)
            print(text)
        except Exception as error:  # any failure of a case fails the run
            failed += 1
            print(f"error: case {name}: {type(error).__name__}: {error}", file=sys.stderr)
    # The test plan's cover points the vectors reach (by the model); make test-pileup-model
    # requires every one in the union of both parameter sets.
    print("COVER hit=" + (",".join(point for point in COVER_POINTS if point in covered) or "none")
          + " missing=" + (",".join(point for point in COVER_POINTS if point not in covered)
                           or "none"))
    print(f"gen_vectors: {len(names) - failed} of {len(names)} cases written to {outdir}, "
          f"{total_cycles} cycles, {params}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
