"""opah_trapezoid top-level vector generator: plays each case of tests/trapezoid/cases through
the cycle model, checks it against the independent reading in check_model.py, and writes
<case>.vec, <case>.ref and <case>.sum into the given folder.

usage: gen_vectors.py OUTDIR [--reduced] [--cases NAME ...]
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
import opah_trapezoid_model as om  # noqa: E402

CASES = ("exp_matched", "exp_mismatched", "step_m0", "impulse_m0", "k_m_extremes", "full_scale",
         "long_dc", "pileup", "valid_gaps", "flush_mid", "reset_mid", "reset_pulse", "settings",
         "saturation", "orphan", "random", "random_noise")

# The specification's targets.
ACCURACY_TARGET_LSB = 1.0
ROUNDING_LSB = 0.5
FLAT_TARGET_LSB = 1


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and an ADC drive them, played through the model as they are
    written, and the marks a case leaves for its figures (pulses whose flat top and tail are
    measured)."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.block = om.Block(params)
        self.rows = []
        self.static = {"rise": 1, "flat": 0, "decay": 0, "trap_shift": 0, "energy_shift": 0,
                       "peak_delay": 0}
        self.marks = []

    # --- pins ------------------------------------------------------------------------------

    def settings(self, **values):
        """The settings pins (captured only at reset release and on a flush)."""
        unknown = set(values) - set(self.static)
        if unknown:
            raise CaseError(f"unknown settings {sorted(unknown)}")
        self.static.update(values)

    def stray(self):
        p = self.params
        return int(self.rng.integers(p.data_min, p.data_max + 1))

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        line.update(pins)
        if "in_data" not in pins:
            # A clock without a sample carries a stray value: the block must ignore it.
            line["in_data"] = self.stray()
        outputs = self.block.step(line)
        self.rows.append((line, outputs, self.block.events))
        return outputs

    def reset(self, cycles=3, **pins):
        for _ in range(cycles):
            self.cycle(rst_n=0, **pins)

    def reset_pulse(self, **pins):
        """rst_n low only between the falling clock edge of this cycle and the next rising edge:
        high at every rising edge."""
        self.cycle(rst_n=0, rst_pulse=1, **pins)

    def start(self, **values):
        """Settings, a reset and the two release clocks: the next clock is x(0)."""
        self.settings(**values)
        self.reset(3)
        self.idle(2)

    def idle(self, cycles, **pins):
        for _ in range(cycles):
            self.cycle(**pins)

    def flush(self, **pins):
        self.cycle(flush=1, **pins)

    def capture(self, **values):
        """New settings taken by a one-clock flush; the next clock is x(0)."""
        self.settings(**values)
        self.flush()

    @property
    def now(self):
        """The cycle the next pins go to."""
        return len(self.rows)

    def play(self, samples, trig=(), valid=1.0, **pins):
        """One sample per valid clock; in_valid low with probability 1 - valid between them.
        `trig`: sample offsets with in_trig. Returns the pins cycle of each sample."""
        trig = set(trig)
        cycles = []
        for offset, value in enumerate(samples):
            while valid < 1.0 and self.rng.random() >= valid:
                self.cycle(**pins)
            cycles.append(self.now)
            self.cycle(in_valid=1, in_data=int(value), in_trig=int(offset in trig), **pins)
        return cycles

    # --- signals ---------------------------------------------------------------------------

    def clip(self, values, allow=False):
        p = self.params
        values = np.rint(np.asarray(values, dtype=np.float64)).astype(np.int64)
        if not allow and (values.min() < p.data_min or values.max() > p.data_max):
            raise CaseError(f"signal {values.min()} .. {values.max()} beyond DATA_W")
        return [int(v) for v in np.clip(values, p.data_min, p.data_max)]

    def exponentials(self, length, pulses, tau, noise=0.0, baseline=0.0, allow_clip=False):
        """x(n) = baseline + sum A exp(-(n - n0) / tau) from n0 on, plus Gaussian noise,
        rounded. `pulses`: (n0, A)."""
        n = np.arange(length, dtype=np.float64)
        signal = np.full(length, float(baseline))
        for first, amplitude in pulses:
            signal += np.where(n >= first, amplitude * np.exp(-(n - first) / tau), 0.0)
        if noise:
            signal += self.rng.normal(0.0, noise, length)
        return self.clip(signal, allow_clip)

    def noise(self, length, full_scale_rate=0.05):
        p = self.params
        values = self.rng.integers(p.data_min, p.data_max + 1, length)
        full = self.rng.random(length) < full_scale_rate
        values[full] = self.rng.choice([p.data_min, p.data_max], int(full.sum()))
        return [int(v) for v in values]

    def matched_decay(self, tau):
        return matched_decay(self.params, tau)

    def nearest_shift(self, k, decay):
        return nearest_shift(self.params, k, decay)

    def energy_shift_for(self, trap_shift):
        return energy_shift_for(self.params, trap_shift)

    def pulses(self, kind, length, pulses, tau, height_ratio=1.0, noise=0.0, valid=1.0):
        """A train of exponential pulses with a trigger on each first sample, every pulse marked
        (its tail measured up to the next pulse); height_ratio is the flat top over the
        amplitude."""
        samples = self.exponentials(length, pulses, tau, noise)
        cycles = self.play(samples, trig=[first for first, _ in pulses], valid=valid)
        for index, (first, amplitude) in enumerate(pulses):
            until = cycles[pulses[index + 1][0]] if index + 1 < len(pulses) else None
            self.mark(kind, cycles[first], amplitude, amplitude * height_ratio, until)
        return cycles

    def mark(self, kind, first_cycle, amplitude, height=None, until_cycle=None):
        """A pulse on the pins from `first_cycle`: kind exact (M = 2^j - 1, 2^sh = k (M + 1)),
        matched (nearest M), small or large (M mismatched); its flat top and its tail up to the
        next pulse (until_cycle, exclusive) are measured."""
        self.marks.append({"kind": kind, "first_cycle": first_cycle, "amplitude": amplitude,
                           "height": height, "until_cycle": until_cycle})


def matched_decay(params, tau):
    """The decay word nearest to a / (1 - a), a = exp(-1 / tau)."""
    a = math.exp(-1.0 / tau)
    return min(int(round(a / (1.0 - a) * (1 << params.decay_frac))), params.decay_all_ones)


def nearest_shift(params, k, decay):
    """The shift with 2^sh nearest to k (M + 1), so the flat top is about the amplitude."""
    return int(round(math.log2(k * (decay / (1 << params.decay_frac) + 1))))


def energy_shift_for(params, trap_shift):
    """An energy shift that keeps DATA_W - 1 bits of the trapezoid and more below."""
    return max(trap_shift - (params.energy_w - params.data_w - 1), 0)


# ---------------------------------------------------------------------------------------------
# Figures.


def span(values):
    return f"{min(values)}..{max(values)}" if values else "none"


def flat_figures(params, rec, record):
    """Flat top and tail of every marked pulse from the expected trapezoid samples."""
    by_cycle = {sample["cycle"]: sample for sample in record["samples"]}
    epochs = record["epochs"]
    figures = {"flat_span": [], "flat_dev": [], "tail": [], "tail_mismatched": []}
    measured = []
    for mark in rec.marks:
        first = by_cycle.get(mark["first_cycle"])
        if first is None:
            raise CaseError(f"marked pulse at cycle {mark['first_cycle']} is not a sample")
        epoch = epochs[first["epoch"]]
        samples = epoch.samples
        n0 = first["n"]
        k, l = epoch.k, epoch.l
        flat = samples[n0 + k - 1:n0 + l]
        if len(flat) != l - k + 1 or any(sample["fate"] != "out" for sample in flat):
            raise CaseError(f"flat top of the pulse at cycle {mark['first_cycle']} not out")
        values = [sample["trap"] for sample in flat]
        if any(sample["sat"] for sample in flat):
            raise CaseError(f"flat top of the pulse at cycle {mark['first_cycle']} saturated")
        tail = [sample["trap"] for sample in samples[n0 + k + l - 1:]
                if sample["fate"] == "out"
                and (mark["until_cycle"] is None or sample["cycle"] < mark["until_cycle"])]
        if not tail:
            raise CaseError(f"no tail measured after the pulse at cycle {mark['first_cycle']}")
        entry = {"mark": mark, "flat": values, "tail": tail, "span": max(values) - min(values)}
        measured.append(entry)
        if mark["kind"] in ("exact", "matched"):
            figures["flat_span"].append(entry["span"])
            figures["tail"].append(max(abs(value) for value in tail))
            if mark["kind"] == "exact":
                figures["flat_dev"].append(max(abs(value - mark["height"]) for value in values))
        else:
            figures["tail_mismatched"].append(max(abs(value) for value in tail))
    return figures, measured


def summarize(params, rec, record):
    """Figures of one case, from the model's clocks and the sample-level record."""
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    latencies = []
    energy_latency = []
    energy_pipeline = []
    energy_minus_peak = []
    for cycle, (_, _, events) in enumerate(rec.rows):
        if cycle + 1 >= len(rec.rows) or not lines[cycle + 1]["rst_n"]:
            continue        # registered at the edge, cleared by the reset that follows it
        if events["trap"] is not None:
            latencies.append(cycle + 1 - events["trap"][2])
        energy = events["energy"]
        if energy is not None:
            trigger_cycle = energy["trigger"][1]
            sample_cycle = energy["sample"][1]
            energy_latency.append(cycle + 1 - trigger_cycle)
            energy_pipeline.append(cycle + 1 - sample_cycle)
            gapless = all(lines[c]["in_valid"] for c in range(trigger_cycle, sample_cycle + 1))
            if gapless:
                energy_minus_peak.append(cycle + 1 - trigger_cycle
                                         - (energy["sample"][0] - energy["trigger"][0]))
    # The trap_valid count on the pins equals the model's outputs.
    outputs = sum(out["trap_valid"] for out in outs)
    if outputs != len(latencies) or outputs != len(record["trap"]):
        raise CaseError(f"{outputs} trap_valid clocks, {len(latencies)} model outputs, "
                        f"{len(record['trap'])} expected")
    trap_errors = [abs(sample["trap"] - sample["ref"]) for sample in record["trap"]
                   if sample["applies"]]
    energy_errors = [abs(event["energy"] - event["ref"]) for event in record["energy"]
                     if event["applies"]]
    for event in record["energy"]:
        if event["sample"] - event["trigger"] != event["peak_delay"]:
            raise CaseError(f"event {event} not peak_delay samples after its trigger")
    summary = {
        "cycles": len(rec.rows),
        "samples": sum(1 for line in lines if line["in_valid"]),
        "outputs": outputs,
        "discarded": len(record["discarded"]),
        "dropped": len(record["dropped"]),
        "cut": len(record["cut"]),
        "in_reset": len(record["unclocked"]),
        "captures": len(record["epochs"]),
        "clamps": len(record["clamps"]),
        "triggers": sum(1 for line in lines if line["in_valid"] and line["in_trig"]),
        "events": len(record["energy"]),
        "pileups": sum(event["pileup"] for event in record["energy"]),
        "orphans": len(record["orphans"]),
        "trap_sat": sum(sample["sat"] for sample in record["trap"]),
        "energy_sat": sum(event["sat"] for event in record["energy"]),
        "latency": span(latencies),
        "energy_latency": span(energy_latency),
        "energy_pipeline": span(energy_pipeline),
        "energy_latency_minus_peak": span(energy_minus_peak),
        "energy_latency_events": len(energy_minus_peak),
        "trap_error": f"{max(trap_errors):.4f}" if trap_errors else "none",
        "trap_error_samples": len(trap_errors),
        "energy_error": f"{max(energy_errors):.4f}" if energy_errors else "none",
        "energy_error_events": len(energy_errors),
    }
    if trap_errors and max(trap_errors) > ROUNDING_LSB:
        raise CaseError(f"trapezoid {max(trap_errors)} LSB from the float64 reference")
    if energy_errors and max(energy_errors) > ROUNDING_LSB:
        raise CaseError(f"energy {max(energy_errors)} LSB from the float64 reference")
    if rec.marks:
        figures, measured = flat_figures(params, rec, record)
        for key in ("flat_span", "flat_dev", "tail", "tail_mismatched"):
            values = figures[key]
            summary[key] = f"{max(values):g}" if values else "none"
        summary["flat_pulses"] = len(figures["flat_span"])
        summary["mismatched_pulses"] = len(figures["tail_mismatched"])
        rec.measured = measured
    return summary


def summary_line(name, summary):
    return f"SUMMARY {name} " + " ".join(f"{key}={value}" for key, value in summary.items())


# ---------------------------------------------------------------------------------------------
# Output files.


def hex_field(value, width):
    return format(om.to_unsigned(int(value), width), "0%dx" % ((width + 3) // 4))


def field_widths(params):
    inputs = om.pin_widths(params)
    outputs = om.output_widths(params)
    return ([(name, inputs[name]) for name in om.INPUT_PINS],
            [(name, outputs[name]) for name in om.OUTPUT_PINS])


def write_vec(path, params, case, rec, summary_text):
    inputs, outputs = field_widths(params)
    derived = params.derived()
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# generated by tests/trapezoid/model/gen_vectors.py from "
                     f"tests/trapezoid/cases/{case.NAME}.py (seed {case.SEED}); build output, "
                     f"not committed\n")
        handle.write(f"# {params}, " + ", ".join(f"{key} {derived[key]}" for key in
                                                 ("S_W", "SHIFT_MAX", "LATENCY")) + "\n")
        handle.write(f"# {summary_text}\n")
        handle.write("# " + " ".join(name for name, _ in inputs + outputs) + "\n")
        for line, out, _ in rec.rows:
            fields = [hex_field(line[name], width) for name, width in inputs]
            fields += [hex_field(out[name], width) for name, width in outputs]
            handle.write(" ".join(fields) + "\n")


def write_ref(path, case, record):
    """The float64 reference of every trapezoid sample and energy event on the pins."""
    rows = [("T", sample["out_cycle"], sample["ref"], sample["applies"])
            for sample in record["trap"]]
    rows += [("E", event["cycle"], event["ref"], event["applies"]) for event in record["energy"]]
    rows.sort(key=lambda row: (row[1], row[0] != "T"))
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# generated by tests/trapezoid/model/gen_vectors.py from "
                     f"tests/trapezoid/cases/{case.NAME}.py; build output, not committed\n")
        handle.write("# kind (T trap_data, E energy), cycle, float64 reference in output LSB, "
                     "accuracy target applies (0: saturated or beyond the output range)\n")
        for kind, cycle, value, applies in rows:
            handle.write(f"{kind} {cycle} {value:.17g} {applies}\n")


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/trapezoid/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_trapezoid_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def play_case(name, params):
    """Build one case, check it against the spec reading; returns (case, recipe, summary,
    record)."""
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
    check = getattr(case, "check", None)
    if check is not None:
        check(rec, params, summary, record)
    return case, rec, summary, record


def main():
    parser = argparse.ArgumentParser(description="write the top-level vectors of every case")
    parser.add_argument("outdir")
    parser.add_argument("--reduced", action="store_true", help="the reduced parameter set")
    parser.add_argument("--cases", nargs="+", default=None, help="case names (default: all)")
    args = parser.parse_args()
    params = om.REDUCED if args.reduced else om.DEFAULT
    outdir = pathlib.Path(args.outdir)
    outdir.mkdir(parents=True, exist_ok=True)
    names = [name for item in args.cases for name in item.split(",")] if args.cases else list(CASES)
    failed = 0
    total_cycles = 0
    for name in names:
        try:
            case, rec, summary, record = play_case(name, params)
            text = summary_line(name, summary)
            write_vec(outdir / f"{name}.vec", params, case, rec, text)
            write_ref(outdir / f"{name}.ref", case, record)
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
