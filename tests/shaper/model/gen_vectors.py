"""opah-shaper top-level vector generator: plays each case of tests/shaper/cases through the cycle model
and writes <case>.vec (and <case>.ref for single-set cases) into the given folder.

usage: gen_vectors.py OUTDIR [--reduced] [--cases NAME ...]
"""

import argparse
import importlib.util
import pathlib
import sys

import numpy as np

HERE = pathlib.Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))

import check_model  # noqa: E402
import opah_model as om  # noqa: E402
import reference as ref  # noqa: E402

CASES = ("tone", "impulse_near_circle", "step_saturation", "swap_toggle", "random", "bad_frames",
         "throughput", "coef_extremes", "rc6_tau5us", "butterworth_50k_dc", "tone_butterworth_20k",
         "rc6_tau20us")
ACCURACY_TARGET_LSB = 2.0


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and an ADC drive them, played through the model as they are
    written so a case can react to the block's outputs (for example wait for coef_busy to fall)."""

    def __init__(self, params):
        self.params = params
        self.block = om.Block(params)
        self.rows = []
        self.static = {"trig_threshold": 0, "trig_hysteresis": 0, "trig_negative": 0}
        self.source = None
        self.samples = []
        self.first_sample_cycle = None
        self.disturbed_after_first = False
        self.counts = {"accepted": 0, "rejected": 0, "refused": 0, "flush": 0, "reset": 0}
        self.accepted_cycles = []

    def settings(self, **settings):
        self.static.update(settings)

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        if self.source is not None:
            line.update(self.source())
        line.update(pins)
        outputs = self.block.step(line)
        events = self.block.events
        cycle = len(self.rows)
        for name in ("accepted", "rejected", "refused"):
            self.counts[name] += events[name]
        if events["accepted"]:
            self.accepted_cycles.append(cycle)
        self.counts["flush"] += int(line["rst_n"] and line["flush"])
        self.counts["reset"] += int(not line["rst_n"])
        started = self.first_sample_cycle is not None
        if started and (not line["rst_n"] or line["flush"] or events["accepted"]):
            self.disturbed_after_first = True
        if events["captured"] and line["adc_valid"] and not line["flush"]:
            if not started:
                self.first_sample_cycle = cycle
            self.samples.append(om.to_signed(line["adc_data"], self.params.data_w))
        self.rows.append((line, outputs))
        return outputs

    def peek(self):
        return self.block.peek()

    def reset(self, cycles=4):
        for _ in range(cycles):
            self.cycle(rst_n=0, adc_valid=0)

    def wait(self, cycles, **pins):
        for _ in range(cycles):
            self.cycle(**pins)

    def wait_not_busy(self):
        while self.peek()["coef_busy"]:
            self.cycle()

    def shift(self, bits, rng=None, gap_rate=0.0, commit_last=False):
        for index, bit in enumerate(bits):
            while rng is not None and rng.random() < gap_rate:
                self.cycle()
            last = index == len(bits) - 1
            self.cycle(coef_load=1, coef_data=int(bit), coef_commit=int(commit_last and last))
        return self.block.events

    def commit(self, expect=None, **pins):
        self.cycle(coef_commit=1, **pins)
        return self.check_commit(expect)

    def check_commit(self, expect):
        events = self.block.events
        if expect is not None and bool(events["accepted"]) != bool(expect):
            state = "not accepted" if expect else "accepted"
            raise CaseError(f"cycle {len(self.rows) - 1}: commit {state}")
        return events

    def load_frame(self, coefsets, together=False, rng=None, gap_rate=0.0, expect=True, **pins):
        """Shift a frame and commit it, in its own clock or with the last bit."""
        bits = om.frame_bits(self.params, coefsets)
        if together:
            self.shift(bits[:-1], rng, gap_rate)
            self.cycle(coef_load=1, coef_data=bits[-1], coef_commit=1, **pins)
            return self.check_commit(expect)
        self.shift(bits, rng, gap_rate)
        return self.commit(expect, **pins)

    def play(self, values, valid=None, ovr=None):
        for index, value in enumerate(values):
            self.cycle(adc_valid=1 if valid is None else int(valid[index]), adc_data=int(value),
                       adc_ovr=0 if ovr is None else int(ovr[index]))

    def drain(self):
        self.wait(self.params.latency + 2, adc_valid=0)

    def accuracy_stream(self, coefsets, samples):
        """Reset, load and commit one set, let the swap leave the cascade, flush once, then one
        sample every clock from zero filter state, and drain."""
        self.reset(4)
        self.wait(3)
        self.load_frame(coefsets)
        self.wait_not_busy()
        self.cycle(flush=1)
        self.play(samples)
        self.drain()

    def check_unclamped_stream(self, samples):
        """adc_valid high for exactly `samples` clocks in a row, and no section clamped on the way:
        out_sat low on every output, sat_sticky zero in every cycle."""
        valid_in = [line["adc_valid"] for line, _ in self.rows]
        first = valid_in.index(1)
        if sum(valid_in) != samples or not all(valid_in[first:first + samples]):
            raise CaseError(f"adc_valid not high for {samples} clocks in a row")
        if any(out["out_valid"] and out["out_sat"] for _, out in self.rows):
            raise CaseError("an output sample was clamped")
        if any(out["sat_sticky"] for _, out in self.rows):
            raise CaseError("a section clamped (sat_sticky set)")


def hex_field(value, width):
    return format(om.to_unsigned(int(value), width), "0%dx" % ((width + 3) // 4))


def field_widths(params):
    one = 1
    return ([("rst_n", one), ("adc_valid", one), ("adc_data", params.data_w), ("adc_ovr", one),
             ("coef_load", one), ("coef_data", one), ("coef_commit", one), ("flush", one),
             ("status_clear", one), ("trig_threshold", params.data_w),
             ("trig_hysteresis", params.data_w), ("trig_negative", one)],
            [("out_valid", one), ("out_data", params.data_w), ("out_ovr", one), ("out_sat", one),
             ("trig_pulse", one), ("coef_busy", one), ("coef_error", one), ("coef_sdo", one),
             ("sat_sticky", params.sections)])


def write_vec(path, params, case, rec):
    inputs, outputs = field_widths(params)
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# generated by tests/shaper/model/gen_vectors.py from tests/shaper/cases/{case.NAME}.py "
                     f"(seed {case.SEED}); build output, not committed\n")
        handle.write(f"# {params}, LATENCY {params.latency}, FRAME_BITS {params.frame_bits}\n")
        handle.write("# " + " ".join(name for name, _ in inputs + outputs) + "\n")
        for line, out in rec.rows:
            fields = [hex_field(line[name], width) for name, width in inputs]
            fields += [hex_field(out[name], width) for name, width in outputs]
            handle.write(" ".join(fields) + "\n")


def write_ref(path, params, case, rec, coefsets):
    """The float64 sosfilt value of every output sample and whether the 2 LSB target applies."""
    if rec.disturbed_after_first:
        raise CaseError("a .ref case has a reset, flush or swap after its first sample")
    active = [section.active for section in rec.block.sections]
    if active != [om.normalize_coefs(params, coefs) for coefs in coefsets]:
        raise CaseError("the active set is not the case's coefficient set")
    outputs = [out for _, out in rec.rows if out["out_valid"]]
    if len(outputs) != len(rec.samples):
        raise CaseError(f"{len(outputs)} outputs for {len(rec.samples)} samples")
    reference = ref.sosfilt_reference(params, coefsets, rec.samples)
    bound = ref.error_bound(params, coefsets)
    errors = []
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# generated by tests/shaper/model/gen_vectors.py from tests/shaper/cases/{case.NAME}.py: "
                     f"float64 sosfilt value, target applies; error_bound {bound:.6f} LSB\n")
        for out, value in zip(outputs, reference):
            applies = 0 if out["out_sat"] else 1
            if applies:
                errors.append(abs(out["out_data"] - float(value)))
            handle.write(f"{float(value):.9f} {applies}\n")
    if not errors:
        raise CaseError("no output sample where the accuracy target applies")
    worst = max(errors)
    # The model is held to the specification: its bound always, 2 LSB where the bound guarantees
    # it. The requirement itself is judged on the block's outputs (tests/shaper/top/accuracy.py).
    guaranteed = bound + 0.5 <= ACCURACY_TARGET_LSB
    if worst > bound + 0.5 + 1e-9 or (guaranteed and worst > ACCURACY_TARGET_LSB):
        raise CaseError(f"model differs from sosfilt by {worst:.4f} LSB (bound {bound:.4f} + 0.5)")
    return worst, bound, len(errors), guaranteed


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/shaper/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def main():
    parser = argparse.ArgumentParser(description="write the top-level vectors of every case")
    parser.add_argument("outdir")
    parser.add_argument("--reduced", action="store_true",
                        help="DATA_W 8, COEF_W 12, COEF_FRAC 10, GUARD_W 4, SECTIONS 2")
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
            case = load_case(name)
            if args.reduced and not case.REDUCED:
                raise CaseError("case is not generated at the reduced parameter set")
            rec = Recipe(params)
            coefsets = case.build(rec, params, np.random.default_rng(case.SEED))
            # Every expected output also from the independent transaction-level reading.
            golden = check_model.golden_outputs(params, [line for line, _ in rec.rows])
            for cycle, ((_, out), want) in enumerate(zip(rec.rows, golden, strict=True)):
                if out != want:
                    raise CaseError(f"cycle {cycle}: cycle model {out} vs spec reading {want}")
            write_vec(outdir / f"{name}.vec", params, case, rec)
            triggers = sum(out["trig_pulse"] for _, out in rec.rows)
            clamped = sum(out["out_sat"] and out["out_valid"] for _, out in rec.rows)
            line = (f"{name}: {len(rec.rows)} cycles, {len(rec.samples)} samples, "
                    f"{rec.counts['accepted']} swaps, {rec.counts['rejected']} rejected and "
                    f"{rec.counts['refused']} refused, {rec.counts['flush']} flushes, "
                    f"{triggers} triggers, {clamped} saturated outputs")
            if case.REFERENCE:
                worst, bound, checked, guaranteed = write_ref(outdir / f"{name}.ref", params,
                                                              case, rec, coefsets)
                line += (f"; model vs sosfilt {worst:.4f} LSB over {checked} samples "
                         f"(error_bound {bound:.4f} + 0.5)")
                if not guaranteed:
                    line += (f", above {ACCURACY_TARGET_LSB} LSB: no guarantee, the requirement "
                             f"is judged by the top-level accuracy check")
            check = getattr(case, "check", None)
            if check is not None:
                check(rec, params)
            total_cycles += len(rec.rows)
            print(line)
        except Exception as error:  # any failure of a case fails the run
            failed += 1
            print(f"error: case {name}: {type(error).__name__}: {error}", file=sys.stderr)
    print(f"gen_vectors: {len(names) - failed} of {len(names)} cases written to {outdir}, "
          f"{total_cycles} cycles, {params}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
