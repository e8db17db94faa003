# opah-shaper

A sixth-order IIR pulse shaper for a detector front-end ASIC (sky130hd, one 25 MHz clock), in
hand-written synthesizable SystemVerilog. One 16-bit ADC sample per clock runs through three
cascaded direct-form-I biquads, each closing its feedback sum in one cycle with a written-out
radix-4 Booth and carry-save datapath, and leaves with a one-clock threshold trigger 5 clocks
later. Coefficients (Q2.24) arrive on a three-pin serial loader and swap in whole between samples.

The contract is the specification, `doc/shaper.rst`: ports, formats, pipeline, loader and swap,
discriminator, events, and the verification plan.

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `opah_shaper.f` is the file list every tool reads, `opah_shaper.vlt` the Verilator waiver file (no waivers) |
| `doc/` | the specification (reStructuredText) |
| `tests/` | reference model, cases, checkers, unit and top-level benches, coverage, mutants, gate-level benches (see `tests/README.md`) |
| `formal/` | SymbiYosys proofs (see `formal/README.md`) |
| `flow/` | OpenROAD flow settings, constraints, report script (see `flow/README.md`) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys with yices and
bitwuzla, eqy, Python 3.11 with NumPy and SciPy (`pip install -r tests/requirements.txt`).

The test command, which CI (`.ci/run`) runs:

```
make lint test elab formal coverage mutants
```

- `make lint`: Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on the RTL at the
  default and a reduced parameter set, and the Verible format check on every SystemVerilog file.
- `make test`: the model's checks, the unit benches (arith, biquad, loader, disc, stages) and the
  top-level bench, all with assertions on and from random initial state, ending with a
  `N passed, N failed` line.
- `make elab`: Yosys reads the whole design at both parameter sets and fails on a latch, a
  combinational loop, an undriven or multiply driven net, or a register initial value.
- `make formal`: 18 complete SymbiYosys proofs (`make formal-slow` runs 5 more that take minutes
  each).
- `make coverage`: line and branch coverage of `rtl/` over every bench and the test plan's cover
  points; fails below 90 %.
- `make mutants`: 30 one-line faults from `tests/shaper/mutants/mutants.tsv`, each on a copy of `rtl/`.

Outside CI: `make synth`, `make pnr` (OpenROAD flow, needs `FLOW_HOME` and `PDK_ROOT`) and
`make gatelevel` (the synthesized netlist in Icarus from unknown values and in Verilator).

## Targets

| target | requirement | last measured | measured by |
|---|---|---|---|
| throughput | one sample per clock | 3000 outputs in 3000 cycles, 1.000 samples/clock | `make test` (top bench, throughput case) |
| latency adc_valid to out_valid and to trig_pulse | no more than 6 clocks | 5 clocks for every sample of every case (the specification's fixed 5) | `make test` (top bench) |
| accuracy against SciPy float64 `sosfilt`, stable filters, outside saturation | within 2 LSB | 0.515 LSB largest (tone case) | `make test` (top bench, `tests/shaper/top/accuracy.py`) |
| timing at 25 MHz, slow corner | no negative slack | +18.0 ns worst setup after synthesis; +10.1 ns after global route (layout not completed) | `make synth`; `make pnr` |
| code coverage of the RTL | 90 % lines and branches | 100 % lines (158/158), 100 % branches (78/78), 16/16 cover points | `make coverage` |

## Known issues

- Layout not completed: the one `make pnr` run passed placement, clock tree and global route
  with no negative slack (+10.1 ns setup at the slow corner, +0.22 ns hold at the fast one) but
  was stopped in detailed routing with 56,153 router violations after two iterations, so every
  net routed, no router DRC violation and post-route slack are not shown (`flow/README.md`).
  Both corners use the kit's nominal RC rules.
- Arithmetic proofs at small widths only: Booth and carry-save against `*` is proved up to 7x7
  in `make formal` (8x8 in `make formal-slow`) and the two-product multiply-add at 4x4; larger
  widths did not finish. At the default widths the datapath is checked by simulation
  (`test-arith`, `test-biquad`, `test-top`), not proved.
- The section's full DF-I equation is proved only in pieces (operand and coefficient selection,
  epoch, round and clamp, pre-term range); the composition over samples is argued, not proved.
  The loader's count and bad-frame logic and the discriminator's arming are not proved formally
  (their benches and checkers cover them).
- Line coverage says nothing about continuous assignments: Verilator puts no coverage point on
  them, so `opah_booth_pp`, `opah_csa_3to2` and `opah_shaper` have none; toggle and expression
  coverage are not run.
- The top-level bench pulses the synchronized reset net once before the first clock edge: with
  random initial values a reset that is low from time zero has no falling edge in simulation, so
  edge-triggered flops would keep random values until the first edge.
- The reference model and its second golden in `tests/shaper/model/check_model.py` come from the same
  reading of the specification; the RTL benches are the independent check of that reading.
- The worst-case error bound (`tests/shaper/model/reference.py`) sums the impulse response over 80 time
  constants and does not bound the tail beyond.
- The discriminator masks `flush` itself although the output stage already does: the second mask
  is invisible at the top level (a mutant there would be equivalent).
- The gate-level Verilator run replaces the kit's two flop cells with behavioural models: with
  the kit's own models Verilator 5.052 moved a flop chain two places in one clock (Icarus runs
  the kit's models as they are).
- The mutants are all killed by unit benches; they say nothing about the strength of the
  top-level bench alone. The table is tied to the current RTL line numbers.
