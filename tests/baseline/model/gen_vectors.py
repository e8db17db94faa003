"""opah_baseline top-level vector generator: plays each case of tests/baseline/cases through the
cycle model, checks it against the sample-level reading in check_model.py, and writes
<case>.vec, <case>.sum and, for the drift cases, <case>.ref into the given folder. The shut
cases also set the pins cycle from which the Shut limit's bound, counted by its rules from the
case's own inputs, requires every sample outside the trigger spans restored.

usage: gen_vectors.py OUTDIR [--reduced] [--cases NAME ...] [--generics "DATA_W=8 ..."]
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
import opah_baseline_model as om  # noqa: E402

CASES = ("const_noise", "drift_ramp", "drift_sine", "pulses_trig", "pulses_selfgate", "withdraw",
         "n_zero", "n_max", "full_scale", "valid_gaps", "flush_mid", "reset_mid", "reset_pulse",
         "settings", "status_race", "random", "shut_step", "shut_drift", "shut_triggers")


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and an ADC drive them, played through the model as they are
    written; `truth` holds the injected true baseline of every sample of a drift case."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.block = om.Block(params)
        self.rows = []
        self.static = {"avg_log2": 0, "gate_threshold": params.threshold_max, "gate_hold": 0,
                       "pre_guard": 0}
        self.truth = {}
        self.drift = False
        self.recover = None
        self.notes = {}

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
        """One cycle whose rst_n is low only between its two edges: the bench makes it a short
        pulse after the falling clock edge, which no rising edge sees."""
        self.cycle(rst_n=0, **{om.RESET_PULSE: 1}, **pins)

    def start(self, **values):
        """Settings, a reset and the two release clocks: the next clock is r+1, the first whose
        pins are registered (and captured)."""
        self.settings(**values)
        self.reset(3)
        self.idle(2)

    def idle(self, cycles, **pins):
        for _ in range(cycles):
            self.cycle(**pins)

    def flush(self, **pins):
        self.cycle(flush=1, **pins)

    def capture(self, **values):
        """New settings taken by a one-clock flush; the next clock is the first new sample."""
        self.settings(**values)
        self.flush()

    @property
    def now(self):
        """The cycle the next pins go to."""
        return len(self.rows)

    @property
    def working(self):
        """The clamped values of the setting pins as they are now."""
        values, _ = check_model.settings_of(self.params, self.static)
        return values

    def play(self, samples, trig=(), valid=1.0, truth=None, **pins):
        """One sample per valid clock (None: a clock without a sample); in_valid low with
        probability 1 - valid between samples. `trig`: sample offsets with in_trig. `truth`: the
        true baseline of each sample. Returns the pins cycle of each sample."""
        trig = set(trig)
        cycles = []
        for offset, value in enumerate(samples):
            while valid < 1.0 and self.rng.random() >= valid:
                self.cycle(**pins)
            cycles.append(self.now)
            if truth is not None:
                self.truth[self.now] = float(truth[offset])
            if value is None:
                self.cycle(in_trig=int(offset in trig), **pins)
            else:
                self.cycle(in_valid=1, in_data=int(value), in_trig=int(offset in trig), **pins)
        return cycles

    def trigger_spans(self):
        """The pins cycles of the triggers in force since the last reset or capture, each with
        the working G and H: [(t, G, H)]."""
        spans = []
        for cycle, (line, _, _) in enumerate(self.rows):
            if not line["rst_n"] or line["flush"]:
                spans = []
            elif line["in_trig"]:
                spans.append(cycle)
        guard, hold = self.working["G"], self.working["H"]
        return [(cycle, guard, hold) for cycle in spans]

    def recovery(self, first, estimate, band):
        """The Shut limit's bound, counted from the case's own inputs and never from the model.
        `first` is the pins cycle of the first sample after the last admission (the shut counter
        is 0 there) and `estimate` (low, high) the case's own bound on the baseline of the full
        window that every later sample is compared with until the restart. Counted samples:
        valid, no trigger, outside every trigger's hold (t+1 .. t+H), each of which must lie
        more than T beyond the whole bound, so that it self-gates and nothing between them is
        admitted (a trigger's own sample is withdrawn, one in its hold is held). The
        SHUT_LIMIT-th restarts the window; the 2^N valid samples after it outside every span
        t - G .. t + H fill it (none self-gates while it fills); every sample from the pins
        cycle after the last of them on must be restored within `band` LSB of zero, outside the
        trigger spans. Call it once the case's samples are played (the triggers after the
        restart count for the fill); the bound is checked again at the end (no reset or flush
        from `first` on)."""
        working = self.working
        threshold = working["T"]
        low, high = estimate
        spans = self.trigger_spans()
        counted = []
        restart = None
        for cycle in range(first, len(self.rows)):
            line = self.rows[cycle][0]
            if not line["rst_n"] or line["flush"]:
                raise CaseError(f"a reset or flush in pins cycle {cycle}, inside the shut")
            if not line["in_valid"] or line["in_trig"] \
                    or any(t < cycle <= t + hold for t, _, hold in spans):
                continue
            x = om.to_signed(line["in_data"], self.params.data_w)
            if not (x - high > threshold or low - x > threshold):
                raise CaseError(f"the sample of pins cycle {cycle} ({x}) is not more than T = "
                                f"{threshold} from the estimate's bound {low}..{high}")
            counted.append(cycle)
            if len(counted) == self.params.shut_limit:
                restart = cycle
                break
        if restart is None:
            raise CaseError(f"{len(counted)} counted samples from pins cycle {first}, the shut "
                            f"limit is {self.params.shut_limit}")
        fill = [cycle for cycle in range(restart + 1, len(self.rows))
                if self.rows[cycle][0]["in_valid"]
                and not any(t - guard <= cycle <= t + hold for t, guard, hold in spans)]
        width = 1 << working["N"]
        if len(fill) < width:
            raise CaseError(f"{len(fill)} admissible samples after the restart of pins cycle "
                            f"{restart}, the window takes {width}")
        restored_from = fill[width - 1] + 1
        self.recover = {"first": first, "restart": restart, "admitted": fill[0],
                        "from": restored_from, "band": int(band), "spans": spans}
        return restored_from

    def check_recovery(self, summary, record, least):
        """A shut case's record as the Shut limit says, from the model's run: the model's
        restart exactly at the counted SHUT_LIMIT-th sample, and none after it; no admission from
        the first counted sample until the first admissible one after the restart; the window
        full from recover_from on exactly; and at least `least` samples from there on outside
        the trigger spans, each restored within the band."""
        recover = summary["recover_from"]
        band = summary["recover_band"]
        first, restart = self.recover["first"], self.recover["restart"]
        restarts = [cycle for cycle, (_, _, events) in enumerate(self.rows)
                    if events["shut_restart"]]
        # The gate restarts in the s1 clock of its slot, the cycle after the slot's pins.
        model_restarts = [cycle - 1 for cycle in restarts if cycle - 1 >= first]
        if model_restarts != [restart]:
            raise ValueError(f"the model restarts at pins cycles {model_restarts[:5]} from "
                             f"{first}, the rules give {restart} alone")
        samples = {sample["cycle"]: sample for sample in record["samples"]}
        admitted = [cycle for cycle, sample in samples.items()
                    if cycle >= first and sample["admit"]]
        if not admitted or min(admitted) != self.recover["admitted"]:
            got = min(admitted) if admitted else "none"
            raise ValueError(f"first admission from pins cycle {first} at {got}, the restart "
                             f"gives {self.recover['admitted']}")
        before = [samples[cycle] for cycle in sorted(samples) if cycle < recover]
        after = [samples[cycle] for cycle in sorted(samples) if cycle >= recover]
        if not before or not after or before[-1]["full"] or not after[0]["full"]:
            raise ValueError(f"the window is not full from pins cycle {recover} on exactly")
        spans = self.trigger_spans()
        late = [sample for sample in after if not any(t - guard <= sample["cycle"] <= t + hold
                                                      for t, guard, hold in spans)]
        missed = [sample["cycle"] for sample in late if sample["fate"] != "out"
                  or not sample["full"] or abs(sample["out"]) > band]
        if len(late) < least or missed:
            raise ValueError(f"{len(late)} samples from pins cycle {recover} outside the trigger "
                             f"spans, not restored within {band}: {missed[:5]}")

    # --- signals ---------------------------------------------------------------------------

    def level(self, fraction):
        """A level as a fraction of full scale, in LSB."""
        return int(round(fraction * self.params.data_max))

    def clip(self, values):
        p = self.params
        values = np.floor(np.asarray(values, dtype=np.float64) + 0.5).astype(np.int64)
        return [int(v) for v in np.clip(values, p.data_min, p.data_max)]

    def noise(self, length, sigma):
        if not sigma:
            return np.zeros(length)
        return self.rng.normal(0.0, sigma, length)

    def pulse_shape(self, amplitude, rise, tau):
        """A detector pulse: a linear leading edge over `rise` samples to the peak, then an
        exponential decay of time constant tau, until below 0.5 LSB. Returns (shape, the
        offset of the first sample above half the amplitude: where a leading-edge
        discriminator triggers)."""
        shape = [amplitude * index / rise for index in range(rise)]
        index = 0
        while True:
            value = amplitude * math.exp(-index / tau)
            if abs(value) < 0.5:
                break
            shape.append(value)
            index += 1
        trigger = next(i for i, value in enumerate(shape) if abs(value) > abs(amplitude) / 2)
        return shape, trigger

    def train(self, length, baseline, pulses, rise, tau, sigma=0.0):
        """A stream: baseline (a number or an array per sample), pulses (first sample, amplitude)
        on it, Gaussian noise. Returns (float signal, trigger offsets, base array)."""
        base = np.broadcast_to(np.asarray(baseline, dtype=np.float64), (length,)).copy()
        signal = base + self.noise(length, sigma)
        triggers = []
        for first, amplitude in pulses:
            shape, trigger = self.pulse_shape(amplitude, rise, tau)
            end = min(first + len(shape), length)
            signal[first:end] += np.asarray(shape[:end - first])
            if first + trigger < length:
                triggers.append(first + trigger)
        return signal, triggers, base

    def pulse_length(self, rise, tau, amplitude=None):
        shape, trigger = self.pulse_shape(amplitude or self.level(0.4), rise, tau)
        return len(shape), trigger


# ---------------------------------------------------------------------------------------------
# Figures.


def span(values):
    return f"{min(values)}..{max(values)}" if values else "none"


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


def quiet_from(rec):
    """The bound holds only as it was counted: from its first counted sample to the end no reset
    or flush, the case ends after the bound's cycle, and no trigger came after it was counted."""
    lines = [line for line, _, _ in rec.rows]
    recover = rec.recover
    first, last = recover["first"], recover["from"]
    if last >= len(lines):
        raise CaseError(f"the case ends in cycle {len(lines) - 1}, before its bound {last}")
    for cycle in range(first, len(lines)):
        if not lines[cycle]["rst_n"] or lines[cycle]["flush"]:
            raise CaseError(f"a reset or flush in cycle {cycle}, yet the bound counts from cycle "
                            f"{first}")
    if rec.trigger_spans() != recover["spans"]:
        raise CaseError("a trigger after the bound was counted")


def summarize(params, rec, record):
    """Figures of one case, from the model's clocks and the sample-level record; the .ref rows
    of a drift case."""
    p = params
    lines = [line for line, _, _ in rec.rows]
    outs = [out for _, out, _ in rec.rows]
    events = [events for _, _, events in rec.rows]
    latencies = []
    guards = []
    out_pin_cycles = []
    for cycle, event in enumerate(events):
        output = event["output"]
        if output is None or cycle + 1 >= len(rec.rows) or not lines[cycle + 1]["rst_n"]:
            continue        # registered at the edge, cleared by the reset that follows it
        latencies.append(cycle + 1 - output["pin_cycle"] - output["guard"])
        guards.append(output["guard"])
        out_pin_cycles.append(output["pin_cycle"])
    valid_cycles = [cycle for cycle, out in enumerate(outs) if out["out_valid"]]
    expected_out = sorted(sample["cycle"] for sample in record["samples"]
                          if sample["fate"] == "out")
    if len(valid_cycles) != len(latencies) or out_pin_cycles != expected_out:
        raise CaseError(f"{len(valid_cycles)} out_valid clocks, {len(latencies)} model outputs, "
                        f"{len(expected_out)} expected")
    restored = [cycle for cycle, out in enumerate(outs) if out["restored_ok"]]
    saturated = [out for out in outs if out["out_valid"] and out["out_sat"]]
    fates = [sample["fate"] for sample in record["samples"]]
    withdraws = record["withdraws"]
    out_samples = [sample for sample in record["samples"] if sample["fate"] == "out"]
    summary = {
        "cycles": len(rec.rows),
        "inputs": sum(1 for line in lines if line["in_valid"]),
        "samples": len(valid_cycles),
        "outputs": len(valid_cycles),
        "admitted": sum(out["out_admitted"] for out in outs),
        "restored": len(restored),
        "first_restored": restored[0] if restored else "none",
        "saturated": len(saturated),
        "sat_high": sum(1 for out in saturated if out["out_data"] == p.data_max),
        "sat_low": sum(1 for out in saturated if out["out_data"] == p.data_min),
        "latency": span(latencies),
        "guard": span(guards),
        "captures": len(record["segments"]),
        "clamps": len(record["clamps"]),
        "triggers": sum(1 for withdraw in withdraws if withdraw["trig"]),
        "trig_in_gap": sum(1 for withdraw in withdraws if withdraw["trig"]
                           and not withdraw["valid"]),
        "self_gates": sum(withdraw["self_gate"] for withdraw in withdraws),
        "retriggers": sum(withdraw["in_hold"] for withdraw in withdraws),
        "restarts": sum(event["shut_restart"] for event in events),
        "held": sum(sample["held"] for sample in out_samples),
        "withdrawn": sum(1 for sample in out_samples if sample["withdrawn"]
                         and not sample["held"]),
        "out_trig": sum(out["out_trig"] for out in outs),
        "dropped": fates.count("dropped"),
        "discarded": len(record["discarded"]),
        "cut": fates.count("cut"),
        "in_reset": len(record["unregistered"]),
        "n_values": ",".join(str(n) for n in sorted({segment["values"]["N"]
                                                     for segment in record["segments"]})),
        "rst_pulses": pulse_cycles(lines),
    }
    ref_rows = None
    if rec.drift:
        one = 1 << p.avg_log2_max
        ref_rows = []
        deviations = []
        for cycle, pin_cycle in zip(valid_cycles, out_pin_cycles):
            if pin_cycle not in rec.truth:
                raise CaseError(f"output of pins cycle {pin_cycle} has no true baseline")
            ref = check_model.round_half_up(check_model.Fraction(rec.truth[pin_cycle])
                                            * one)
            ref_rows.append((cycle, ref))
            if outs[cycle]["restored_ok"]:
                deviations.append(abs(outs[cycle]["baseline_value"] - ref) / one)
        if not deviations:
            raise CaseError("drift case without a restored output")
        summary["max_baseline_dev"] = f"{max(deviations):.4f}"
        summary["dev_samples"] = len(deviations)
    else:
        summary["max_baseline_dev"] = "none"
        summary["dev_samples"] = 0
    if rec.recover is not None:
        quiet_from(rec)
        summary["recover_from"] = rec.recover["from"]
        summary["recover_band"] = rec.recover["band"]
    else:
        summary["recover_from"] = "none"
        summary["recover_band"] = "none"
    return summary, ref_rows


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


def header(params, case, summary_text):
    generics = " ".join(f"{key}={value}" for key, value in params.generics().items())
    return (f"# generated by tests/baseline/model/gen_vectors.py from "
            f"tests/baseline/cases/{case.NAME}.py (seed {case.SEED}); build output, not "
            f"committed\n# params {generics}\n# {summary_text}\n")


def write_vec(path, params, case, rec, summary_text):
    inputs, outputs = field_widths(params)
    with open(path, "w", encoding="ascii") as handle:
        handle.write(header(params, case, summary_text))
        handle.write("# fields " + " ".join(name for name, _ in inputs + outputs) + "\n")
        for line, out, _ in rec.rows:
            fields = [hex_field(line[name], width) for name, width in inputs]
            fields += [hex_field(out[name], width) for name, width in outputs]
            handle.write(" ".join(fields) + "\n")


def write_ref(path, params, case, ref_rows, summary_text):
    """The injected true baseline of every output sample, in baseline_value's units."""
    with open(path, "w", encoding="ascii") as handle:
        handle.write(header(params, case, summary_text))
        handle.write(f"# one line per output sample (out_valid cycle of the .vec) in order: the "
                     f"injected true baseline at the sample's pins cycle, in "
                     f"2^-{params.avg_log2_max} LSB, rounded half up\n")
        for _, ref in ref_rows:
            handle.write(f"{ref}\n")


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/baseline/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_baseline_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def play_case(name, params):
    """Build one case, check it against the reading; returns (case, recipe, summary, record,
    ref rows)."""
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
    summary, ref_rows = summarize(params, rec, record)
    if summary["latency"] != "3..3":
        raise CaseError(f"latency {summary['latency']}, the specification's G + 3")
    check = getattr(case, "check", None)
    if check is not None:
        check(rec, params, summary, record)
    return case, rec, summary, record, ref_rows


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
            case, rec, summary, _, ref_rows = play_case(name, params)
            text = summary_line(name, summary)
            write_vec(outdir / f"{name}.vec", params, case, rec, text)
            if ref_rows is not None:
                write_ref(outdir / f"{name}.ref", params, case, ref_rows, text)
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
