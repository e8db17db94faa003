"""opah_readout top-level vector generator: plays each case of tests/readout/cases through the
cycle model, checks it against the sample-level reading in check_model.py, and writes
<case>.vec and <case>.sum into the given folder.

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
import opah_readout_model as om  # noqa: E402

CASES = ("isolated", "retrigger", "shared_pre", "after_reset", "ready_random", "ready_toggle",
         "ready_stall", "space_boundary", "fifo_full", "flush", "reset_mid", "reset_pulse",
         "settings", "orphan", "valid_gaps", "time_clear", "status_race", "random",
         "random_stress", "throughput", "latency", "bypass", "ring_full_odd", "long_stream")


class CaseError(Exception):
    pass


class Recipe:
    """Pins cycle by cycle as a host and an ADC drive them, played through the model as they are
    written so that a case can react to the block's state (wait until the buffer is empty)."""

    def __init__(self, params, rng):
        self.params = params
        self.rng = rng
        self.block = om.Block(params)
        self.rows = []
        self.static = {"window_pre": 0, "window_post": 0}
        self.ready = 1
        self.sample_index = 0

    # --- pins ------------------------------------------------------------------------------

    def settings(self, pre=None, post=None):
        """The settings pins (captured only at reset release and on a flush)."""
        if pre is not None:
            self.static["window_pre"] = pre
        if post is not None:
            self.static["window_post"] = post

    def data(self):
        """The next ADC sample: a random value, full scale now and then."""
        p = self.params
        self.sample_index += 1
        if self.rng.random() < 0.05:
            return int(self.rng.choice([p.data_min, p.data_max]))
        return int(self.rng.integers(p.data_min, p.data_max + 1))

    def ready_now(self):
        cycle = len(self.rows)
        if callable(self.ready):
            return int(self.ready(cycle))
        if isinstance(self.ready, float):
            return int(self.rng.random() < self.ready)
        return int(self.ready)

    def cycle(self, **pins):
        line = dict(om.PIN_DEFAULTS)
        line.update(self.static)
        line["out_ready"] = self.ready_now()
        line.update(pins)
        if "in_data" not in pins:
            # A clock without a sample carries a stray value: the block must ignore it.
            line["in_data"] = self.data() if line["in_valid"] else int(
                self.rng.integers(self.params.data_min, self.params.data_max + 1))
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

    def idle(self, cycles, **pins):
        for _ in range(cycles):
            self.cycle(**pins)

    def samples(self, count, trig=(), valid=1.0, **pins):
        """`count` clocks of samples, in_valid high with probability `valid`; in_trig on the
        clocks whose offsets are in `trig` (on a clock without a sample it is an orphan)."""
        trig = set(trig)
        for offset in range(count):
            has_sample = valid >= 1.0 or self.rng.random() < valid
            self.cycle(in_valid=int(has_sample), in_trig=int(offset in trig), **pins)

    def samples_until(self, condition, limit, valid=1.0, **pins):
        """Samples (no trigger) until condition(events of the last cycle) holds."""
        for _ in range(limit):
            has_sample = valid >= 1.0 or self.rng.random() < valid
            self.cycle(in_valid=int(has_sample), **pins)
            if condition(self.rows[-1][2]):
                return
        raise CaseError("condition not reached")

    def pulse(self, name, **pins):
        self.cycle(**{name: 1}, **pins)

    def flush(self, **pins):
        self.cycle(flush=1, **pins)

    # --- state -----------------------------------------------------------------------------

    def idle_block(self):
        block = self.block
        return (not block.queue and not block.fifo and block.current is None
                and block.issued_prev is None)

    def drain(self, limit=None, keep_ready=False, **pins):
        """No samples until the stream is empty (an open event stays open), with out_ready high
        or, with keep_ready, as it is."""
        limit = limit or 4 * self.params.buf_samples + 100
        saved = self.ready
        if not keep_ready:
            self.ready = 1
        for _ in range(limit):
            if self.idle_block():
                break
            self.cycle(**pins)
        else:
            raise CaseError("the stream did not drain")
        self.idle(3, **pins)
        self.ready = saved

    def free_space(self):
        return self.block.free_space()


# ---------------------------------------------------------------------------------------------
# Output files.


def hex_field(value, width):
    return format(om.to_unsigned(int(value), width), "0%dx" % ((width + 3) // 4))


def field_widths(params):
    one = 1
    return ([("rst_n", one), ("rst_pulse", one), ("in_valid", one), ("in_data", params.data_w),
             ("in_trig", one), ("flush", one), ("status_clear", one), ("time_clear", one),
             ("window_pre", params.setting_w), ("window_post", params.setting_w),
             ("out_ready", one)],
            [("out_valid", one), ("out_data", 32), ("out_last", one), ("overflow", one),
             ("config_error", one), ("trig_orphan", one), ("events_stored", params.count_w),
             ("events_dropped", params.count_w)])


def summarize(params, rec, record):
    """Figures of one case, from the spec reading's record and the pins."""
    lines = [line for line, _, _ in rec.rows]
    read = record["read_events"]
    latencies = []
    rates = []
    for event in read:
        words = event.words
        header = words[0]
        # Latency: buffer empty at the trigger, out_ready high up to the header, in_valid high
        # through the post part (so the window closes POST clocks after the trigger).
        close_pin = event.close_cycle - 1
        ready_high = all(lines[cycle]["out_ready"]
                         for cycle in range(event.trigger_cycle, header.on_pins_from + 1))
        if (event.empty_at_open and ready_high and not event.truncated
                and close_pin - event.trigger_cycle == event.end - event.triggers[0]
                and len(event.triggers) == 1):
            latencies.append((header.on_pins_from - event.trigger_cycle, event.post))
        sample_words = words[om.HEADER_WORDS:]
        first = sample_words[0].on_pins_from
        last = sample_words[-1].take
        if all(lines[cycle]["out_ready"] for cycle in range(first, last + 1)):
            rates.append((event.length, last - first + 1))
    taken_words = sum(1 for line, out, _ in rec.rows
                      if line["rst_n"] and out["out_valid"] and line["out_ready"])
    summary = {
        "cycles": len(rec.rows),
        "samples": sum(1 for line in lines if line["in_valid"]),
        "written": record["written"],
        "lost": len(record["lost"]),
        "flushed": len(record["flushed"]),
        "in_reset": len(record["unclocked"]),
        "cut_by_reset": len(record["cut"]),
        "triggers": sum(1 for line in lines if line["in_valid"] and line["in_trig"]),
        "stored": sum(1 for event in record["events"] if event.close_cycle is not None),
        "read": len(read),
        "words": taken_words,
        "dropped": len(record["dropped"]),
        "dropped_fifo": sum(1 for reason in record["drop_reasons"] if reason[0] == "fifo"),
        "dropped_space": sum(1 for reason in record["drop_reasons"] if reason[0] == "space"),
        "dropped_lost": sum(1 for reason in record["drop_reasons"] if reason[0] == "lost"),
        "discarded": sum(1 for event in record["events"] if event.discard_cycle is not None),
        "truncated": sum(1 for event in read if event.truncated),
        "short": sum(1 for event in read if event.short),
        "orphans": record["orphans"],
    }
    if latencies:
        offsets = [latency - post for latency, post in latencies]
        summary["latency"] = (f"{min(lat for lat, _ in latencies)}.."
                              f"{max(lat for lat, _ in latencies)}")
        summary["latency_minus_post"] = f"{min(offsets)}..{max(offsets)}"
        summary["latency_events"] = len(latencies)
    else:
        summary["latency"] = "none"
    if rates:
        samples = sum(length for length, _ in rates)
        clocks = sum(clock for _, clock in rates)
        summary["rate"] = f"{samples / clocks:.3f}"
        summary["rate_even"] = "none"
        even = [(length, clock) for length, clock in rates if length % 2 == 0]
        if even:
            even_samples = sum(length for length, _ in even)
            summary["rate_even"] = f"{even_samples / sum(clock for _, clock in even):.3f}"
    else:
        summary["rate"] = "none"
    return summary


def summary_line(name, summary):
    return f"SUMMARY {name} " + " ".join(f"{key}={value}" for key, value in summary.items())


def write_vec(path, params, case, rec, summary_text):
    inputs, outputs = field_widths(params)
    with open(path, "w", encoding="ascii") as handle:
        handle.write(f"# generated by tests/readout/model/gen_vectors.py from "
                     f"tests/readout/cases/{case.NAME}.py (seed {case.SEED}); build output, "
                     f"not committed\n")
        handle.write(f"# {params}, SETTING_W {params.setting_w}\n")
        handle.write(f"# {summary_text}\n")
        handle.write("# " + " ".join(name for name, _ in inputs + outputs) + "\n")
        for line, out, _ in rec.rows:
            fields = [hex_field(line[name], width) for name, width in inputs]
            fields += [hex_field(out[name], width) for name, width in outputs]
            handle.write(" ".join(fields) + "\n")


def load_case(name):
    """A case module by file, so a case name never resolves to a library module."""
    path = HERE.parent / "cases" / f"{name}.py"
    if not path.is_file():
        raise CaseError(f"no case file tests/readout/cases/{name}.py")
    spec = importlib.util.spec_from_file_location(f"opah_readout_case_{name}", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def play_case(name, params):
    """Build one case, check it against the spec reading; returns (case, recipe, summary)."""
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
    return case, rec, summary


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
            case, rec, summary = play_case(name, params)
            text = summary_line(name, summary)
            write_vec(outdir / f"{name}.vec", params, case, rec, text)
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
