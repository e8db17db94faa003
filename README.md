# opah-shaper

A sixth-order IIR pulse shaper for a detector front-end ASIC (sky130hd, one 25 MHz clock), in
hand-written synthesizable SystemVerilog. One 16-bit ADC sample per clock runs through three
cascaded direct-form-I biquads, each closing its feedback sum in one cycle with a written-out
radix-4 Booth and carry-save datapath, and leaves with a one-clock threshold trigger 5 clocks
later. Coefficients (Q2.24) arrive on a three-pin serial loader and swap in whole between samples.

The contract is the specification, `doc/spec.rst`.

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `opah_shaper.f` is the file list every tool reads |
| `doc/` | the specification (reStructuredText) |
| `tests/` | reference model, cases, checkers, unit and top-level benches (see `tests/README.md`) |
| `formal/` | SymbiYosys proofs |
| `flow/` | OpenROAD flow settings and constraints |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys, Python 3.11
with NumPy and SciPy (`pip install -r tests/requirements.txt`).

The test command, which CI (`.ci/run`) runs:

```
make lint test elab
```

- `make lint`: Verilator `--lint-only -Wall` and slang on the RTL at the default and a reduced
  parameter set, and the Verible format check on every SystemVerilog file. Waivers live in
  `rtl/opah_shaper.vlt`, each with its reason.
- `make test`: the model's checks, the unit benches and the top-level bench, ending with a
  `N passed, N failed` line.
- `make elab`: Yosys reads the whole design and fails on a latch, a combinational loop, an
  undriven or multiply driven net, or a register initial value.

## Targets

| target | requirement | measured by |
|---|---|---|
| throughput | one sample per clock | `make test` (top bench) |
| latency adc_valid to out_valid and trig_pulse | no more than 6 clocks | `make test` (top bench) |
| accuracy against SciPy float64 `sosfilt`, stable filters, outside saturation | within 2 LSB | `make test` (top bench) |

## Known issues

None recorded yet.
