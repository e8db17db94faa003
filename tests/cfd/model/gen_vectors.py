"""opah_cfd top-level vector generator: plays each case of tests/cfd/cases through the cycle
model, checks it against the sample-level reading in check_model.py, and writes <case>.vec,
<case>.ref and <case>.sum into the given folder.

usage: gen_vectors.py OUTDIR [--reduced] [--cases NAME ...] [--generics "DATA_W=8 ..."]
"""

import argparse
import importlib.util
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_model  # noqa: E402
import opah_cfd_model as om  # noqa: E402

CASES = ("example", "walk_positive", "walk_negative", "close_crossings", "zero_crossing",
         "missed", "window", "full_scale", "noise", "valid_gaps", "flush", "reset_mid",
         "reset_pulse", "time_clear", "settings", "status_race", "random", "random_stress")

PULSE_SPACING = 48


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and an ADC drive them, played through the model as they are
    written so that a case can react to the block's state."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.block = om.Block(params)
        self.rows = []
        self.static = check_model.named_settings(params)
        self.pulses = []            # pulses with a known true start, for the walk

    # --- levels ----------------------------------------------------------------------------

    def level(self, value):
        """A hand-made level given for 16 bits, scaled so that 1000 is min(1000, full scale)."""
        p = self.params
        return int(round(value * min(1000, p.data_max) / 1000))

    def amplitude(self, value):
        """A pulse amplitude given for 16 bits, scaled by 2^(DATA_W - 16)."""
        return value * 2.0 ** (self.params.data_w - 16)

    def named(self, **overrides):
        """The named settings of the walk study, scaled to DATA_W (W at most WINDOW_MAX)."""
        settings = check_model.named_settings(self.params)
        settings.update(overrides)
        return settings

    def hand(self, **overrides):
        """Settings for hand-made inputs: D 1, f 0.5, thr 400, hyst 200 (as levels), W 16 (at
        most WINDOW_MAX)."""
        settings = {"cfd_delay": 1, "cfd_fraction": self.params.fraction_one // 2,
                    "cfd_negative": 0, "arm_threshold": self.level(400),
                    "arm_hysteresis": self.level(200),
                    "cross_window": min(16, self.params.window_max)}
        settings.update(overrides)
        return settings

    # --- pins ------------------------------------------------------------------------------

    def settings(self, **pins):
        """The settings pins (captured only at reset release and on a flush)."""
        unknown = set(pins) - set(om.SETTING_PINS)
        if unknown:
            raise CaseError(f"unknown settings {sorted(unknown)}")
        self.static.update(pins)

    def stray(self):
        p = self.params
        return int(self.rng.integers(p.data_min, p.data_max + 1))

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        line.update(pins)
        if "in_data" not in pins:
            if line["in_valid"]:
                raise CaseError("a valid sample without in_data")
            # A clock without a sample carries a stray value: the block must ignore it.
            line["in_data"] = self.stray()
        p = self.params
        line["in_data"] = max(p.data_min, min(p.data_max, int(line["in_data"])))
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
            self.cycle(in_valid=0, **pins)

    def sample(self, value, **pins):
        return self.cycle(in_valid=1, in_data=value, **pins)

    def samples(self, values, valid=1.0, **pins):
        """Each value as a sample; with valid < 1 each is preceded by empty clocks, each with
        probability 1 - valid."""
        for value in values:
            while valid < 1.0 and self.rng.random() > valid:
                self.cycle(in_valid=0, **pins)
            self.sample(value, **pins)

    def flush(self, **pins):
        pins.setdefault("in_valid", 0)
        if pins["in_valid"] and "in_data" not in pins:
            pins["in_data"] = self.stray()
        self.cycle(flush=1, **pins)

    def capture(self, **settings):
        """New settings taken by a flush clock."""
        self.settings(**settings)
        self.flush()

    def crrc(self, amplitude, phase, length=PULSE_SPACING, negative=None, group=None, valid=1.0,
             noise=0, decimate=1):
        """A CR-RC^4 pulse (peaking time 8 samples) starting `phase` after its first sample, each
        sample after decimate - 1 empty clocks; with a group and in_valid high, its true start is
        kept for the walk (in stamp units)."""
        p = self.params
        if negative is None:
            negative = bool(self.static["cfd_negative"])
        values = check_model.pulse_samples(p, amplitude, phase, length, negative)
        if noise:
            values = [value + int(self.rng.integers(-noise, noise + 1)) for value in values]
        if group is not None:
            if valid < 1.0 or decimate != 1 or not self.block.sync_out:
                raise CaseError("a walk pulse needs in_valid high and the block out of reset")
            first = len(self.rows)
            self.pulses.append({"first": first, "last": first + length - 1, "group": group,
                                "t0": self.block.stamp_now() + phase, "amplitude": amplitude})
        if decimate == 1:
            self.samples(values, valid=valid)
            return
        for value in values:
            self.idle(decimate - 1)
            self.sample(value)

    def walk_train(self, negative):
        """The walk cases: 9 amplitudes from 1600 to 32000 (1:20, log-spaced, scaled to DATA_W),
        64 random phases, the same set for every amplitude, 48 samples apart, named settings."""
        settings = check_model.named_settings(self.params)
        settings["cfd_negative"] = int(negative)
        self.start(**settings)
        self.samples([0] * 8)
        phases = [float(value) for value in self.rng.random(64)]
        for group, amplitude in enumerate(check_model.AMPLITUDES):
            for phase in phases:
                self.crrc(self.amplitude(amplitude), phase, negative=negative, group=group)
        self.samples([0] * 20)

    def random_session(self, cycles, control=1.0):
        """Random operation until `cycles` clocks: random settings (out of range too) taken at
        flushes, pulses of random amplitude, phase and polarity with a little noise, random
        in_valid density, hand-made close crossings, and flush, reset, time_clear and
        status_clear pulses, these `control` times as often as in the plain random case."""
        p = self.params
        rng = self.rng
        valid = 1.0
        self.start(**self.named())
        seen = len(self.rows)
        while len(self.rows) < cycles:
            # Now and then a control pulse lands while the last crossing's division is in flight.
            crossed = any(events["crossing"] for _, _, events in self.rows[seen:])
            seen = len(self.rows)
            if crossed and rng.random() < 0.05 * control:
                self.samples([0] * int(rng.integers(0, p.fine_w + 2)))
                action = int(rng.integers(0, 4))
                if action == 0:
                    self.reset(int(rng.integers(1, 3)))
                elif action == 1:
                    self.flush(in_valid=1)
                else:
                    self.sample(0, time_clear=int(action == 2), status_clear=int(action == 3))
            choice = rng.random()
            rate = 0.02 * control
            if choice < 0.06:
                valid = float(rng.choice([0.3, 0.7, 0.9, 1.0, 1.0]))
            elif choice < 0.06 + rate:
                self.flush(in_valid=int(rng.random() < 0.5))
            elif choice < 0.06 + 1.5 * rate:
                self.reset(int(rng.integers(1, 4)))
                self.idle(int(rng.integers(0, 3)))
            elif choice < 0.06 + 2.5 * rate:
                self.sample(int(rng.integers(-8, 9)), status_clear=1)
            elif choice < 0.06 + 3.5 * rate:
                self.cycle(in_valid=0, time_clear=1)
            elif choice < 0.06 + 4.5 * rate:
                if rng.random() < 0.3:
                    self.settings(
                        cfd_delay=int(rng.integers(0, 1 << p.delay_pin_w)),
                        cfd_fraction=int(rng.integers(0, p.fraction_one)),
                        cfd_negative=int(rng.integers(0, 2)),
                        arm_threshold=int(rng.integers(p.data_min // 8, p.data_max // 2)),
                        arm_hysteresis=int(rng.integers(0, p.data_max // 4)),
                        cross_window=int(rng.integers(0, 1 << p.window_pin_w)))
                else:
                    self.settings(**self.named(
                        cfd_delay=int(rng.integers(1, p.delay_max + 1)),
                        cfd_fraction=int(rng.integers(p.fraction_one // 4, p.fraction_one)),
                        cfd_negative=int(rng.integers(0, 2)),
                        cross_window=int(np.exp(rng.uniform(0.0, np.log(p.window_max))))))
                self.flush(in_valid=int(rng.random() < 0.5))
            elif choice < 0.14 + 4.5 * rate:
                for _ in range(int(rng.integers(1, 6))):
                    high = int(rng.integers(p.data_max // 2, p.data_max + 1))
                    self.samples([int(rng.integers(-8, 9)), high,
                                  int(rng.integers(p.data_min, high))], valid=valid)
            else:
                negative = bool(self.static["cfd_negative"]) if rng.random() < 0.9 else None
                if negative is None:
                    negative = bool(rng.integers(0, 2))
                amplitude = float(np.exp(rng.uniform(np.log(0.02), np.log(1.5)))) * p.data_max
                self.crrc(amplitude, float(rng.random()), length=int(rng.integers(10, 48)),
                          negative=negative, valid=valid, noise=max(1, p.data_max >> 12))
        self.samples([0] * (p.fine_w + 8))


# ---------------------------------------------------------------------------------------------
# Figures and output files.


def span(values):
    return f"{min(values)}..{max(values)}" if values else "none"


def measure(params, rec, record):
    """Latencies, fine-time errors and the walk from the cycle model's outputs, paired in order
    with the crossings of the sample-level reading. Returns (figures, per-event rows)."""
    p = params
    outs = [out for _, out, _ in rec.rows]
    trigs = [cycle for cycle, out in enumerate(outs) if out["cfd_trig"]]
    times = [cycle for cycle, out in enumerate(outs) if out["time_valid"]]
    seen = [crossing for crossing in record["crossings"] if crossing["trig_cycle"] is not None]
    if len(seen) != len(trigs):
        raise CaseError(f"{len(trigs)} cfd_trig pulses for {len(seen)} crossings")
    trig_of = {}
    trig_latency = []
    for crossing, cycle in zip(seen, trigs):
        trig_latency.append(cycle - crossing["pin_cycle"])
        trig_of[id(crossing)] = cycle
    out_events = [crossing for crossing in record["crossings"]
                  if crossing["event_cycle"] is not None]
    if len(out_events) != len(times):
        raise CaseError(f"{len(times)} time events for {len(out_events)} crossings")
    time_latency = []
    errors = []
    rows = []
    for crossing, cycle in zip(out_events, times):
        time_latency.append(cycle - trig_of[id(crossing)])
        out = outs[cycle]
        error = check_model.fine_error(p, crossing, out["time_fine"])
        errors.append(abs(error))
        reference = (crossing["ref_fraction"] - crossing["named"]) * p.fine_one
        rows.append({"coarse": out["time_coarse"], "fine": out["time_fine"], "ref": reference,
                     "group": -1, "t0": 0.0, "crossing": crossing})
    figures = {"trig_latency": span(trig_latency), "time_latency": span(time_latency),
               "fine_err_max": f"{max(errors):.6f}" if errors else "none"}
    # Walk: each pulse with a true start has exactly one crossing and one time event.
    if rec.pulses:
        by_pin = {row["crossing"]["pin_cycle"]: row for row in rows}
        deltas = {}
        for pulse in rec.pulses:
            found = [pin for pin in by_pin if pulse["first"] <= pin <= pulse["last"]]
            if len(found) != 1:
                raise CaseError(f"walk pulse from cycle {pulse['first']}: {len(found)} events")
            row = by_pin[found[0]]
            row["group"], row["t0"] = pulse["group"], pulse["t0"]
            time = row["coarse"] + row["fine"] / p.fine_one
            deltas.setdefault(pulse["group"], []).append(time - pulse["t0"])
        means = [float(np.mean(values)) for values in deltas.values()]
        figures["walk"] = f"{max(means) - min(means):.6f}"
        figures["jitter_rms"] = f"{max(float(np.std(v)) for v in deltas.values()):.6f}"
        figures["jitter_pp"] = f"{max(float(np.ptp(v)) for v in deltas.values()):.6f}"
        figures["walk_mean"] = f"{min(means):.4f}..{max(means):.4f}"
        figures["walk_pulses"] = len(rec.pulses)
    else:
        figures["walk"] = "none"
    return figures, rows


def summarize(params, rec, record):
    """Figures of one case, from the reading's record and the model's pins."""
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    figures, rows = measure(params, rec, record)
    crossings = record["crossings"]
    pins = [crossing["pin_cycle"] for crossing in crossings]
    errors = [out["config_error"] for out in outs]
    trigs = sum(out["cfd_trig"] for out in outs)
    events = sum(out["time_valid"] for out in outs)
    summary = {
        "cycles": len(rec.rows),
        "samples": sum(1 for line in lines if line["in_valid"]),
        "judged": len(record["judged"]),
        "flushed": len(record["flushed"]),
        "in_reset": len(record["unclocked"]),
        "cut_by_reset": len(record["cut"]),
        "arms": len(record["arms"]),
        "crossings": len(crossings),
        "crossings_zero": sum(1 for crossing in crossings if crossing["c"] == 0),
        "crossings_gap": sum(1 for crossing in crossings if crossing["gap"]),
        "misses": len(record["misses"]),
        "armed_flushed": len(record["armed_flushed"]),
        "armed_cut": len(record["armed_cut"]),
        "trigs": trigs,
        "events": events,
        "events_lost": trigs - events,
        "closest": min((right - left for left, right in zip(pins, pins[1:])), default="none"),
        "missed_count_max": max(out["missed_count"] for out in outs),
        "config_error_rises": sum(1 for left, right in zip(errors, errors[1:])
                                  if right and not left),
        "rst_pulses": pulse_cycles(lines),
    }
    summary.update(figures)
    return summary, rows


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


def summary_line(name, summary):
    return f"SUMMARY {name} " + " ".join(f"{key}={value}" for key, value in summary.items())


def hex_field(value, width):
    return format(om.to_unsigned(int(value), width), "0%dx" % ((width + 3) // 4))


def header(handle, params, case, summary_text):
    handle.write(f"# generated by tests/cfd/model/gen_vectors.py from tests/cfd/cases/"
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


def write_ref(path, params, case, rows, summary_text):
    with open(path, "w", encoding="ascii") as handle:
        header(handle, params, case, summary_text)
        handle.write("# time_coarse time_fine ref_fine group t0\n")
        for row in rows:
            handle.write(f"{hex_field(row['coarse'], params.time_w)} "
                         f"{hex_field(row['fine'], params.fine_w)} {row['ref']:.9f} "
                         f"{row['group']} {row['t0']:.9f}\n")


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/cfd/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_cfd_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def play_case(name, params):
    """Build one case, check it against the reading; returns (case, recipe, summary, rows)."""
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
    summary, rows = summarize(params, rec, record)
    check = getattr(case, "check", None)
    if check is not None:
        check(rec, params, summary, record)
    return case, rec, summary, rows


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
    for name in names:
        try:
            case, rec, summary, rows = play_case(name, params)
            text = summary_line(name, summary)
            write_vec(outdir / f"{name}.vec", params, case, rec, text)
            write_ref(outdir / f"{name}.ref", params, case, rows, text)
            (outdir / f"{name}.sum").write_text(text + "\n", encoding="ascii")
            total_cycles += len(rec.rows)
            print(text)
        except Exception as error:  # any failure of a case fails the run
            failed += 1
            print(f"error: case {name}: {type(error).__name__}: {error}", file=sys.stderr)
    print(f"gen_vectors: {len(names) - failed} of {len(names)} cases written to {outdir}, "
          f"{total_cycles} cycles, {params}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
