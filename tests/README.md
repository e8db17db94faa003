# Tests

Everything here checks the RTL against the blocks' specifications (`doc/<block>.rst`). Expected
values come from each block's reference model (Python integers, written from the specification
by someone other than the designer) or from an independent float64 reference; never from the
design.

| folder | what |
|---|---|
| `<block>/model/` | the block's reference model, its own checks (a second reading of the specification) and the vector generator; for the companion blocks, `README.md` there gives the model interface and the vector fields |
| `<block>/cases/` | the project's own case definitions: stimulus recipes, settings, fixed seeds |
| `<block>/checkers/` | checker modules with concurrent SVA and cover properties, bound to the units by `bind` |
| `<block>/unit/<name>/` | a unit bench: `bench.mk`, the SystemVerilog bench, its vector generator if any |
| `<block>/top/` | the block's top-level bench |
| `<block>/block.mk` | the block's bench list (`<block>_TESTS`) and includes |
| `<block>/coverage.mk`, `<block>/coverage_exclusions.txt` | the block's lists for `make coverage` |
| `shaper/mutants/`, `shaper/gate/` | the shaper's mutant table and gate-level benches |
| `mutants/` | the block-generic mutant runner (`README.md` there) |
| `common/` | bench code shared by blocks: the random generator and the verdict policy; for the companion top benches, the text helpers and summary-file reader (`tb_text_pkg`), the vector-file reader with its cycle timing and plusarg helpers (`tb_vector_pkg`) and the clock, power-on reset pulse and cycle watchdog (`tb_bench_clock`); and the project's simulation model of the SRAM macro |
| `fixtures/` | files from elsewhere (none so far) |

## Conventions

- Every bench folder has a `bench.mk` that defines `test-<name>`; the top Makefile includes it.
  A bench builds into `$(BUILD)/<name>/` only, with `$(BENCH_VFLAGS)` (assertions on, random
  initial state) and runs with `$(BENCH_RUNFLAGS)` and a fixed `+verilator+seed+N`.
- A bench is self-checking: it ends with `$fatal` on any mismatch, on its cycle watchdog or when an
  input file is missing or malformed, and prints one `PASS <bench>: ...` line otherwise.
- Generated vectors go to `$(BUILD)`, never into the repository, unless committed with their
  generator and saying so in their header.

## The shaper's model interface

`shaper/model/opah_model.py`:

- `Params(data_w=16, coef_w=27, coef_frac=24, sections=3, guard_w=17)` with the derived constants
  `sample_w`, `latency`, `frame_bits`, `acc_w`, `y_min`, `y_max`.
- A coefficient set is a tuple of five ints `(b0, b1, b2, a1, a2)`, two's complement values in
  COEF_W bits, a1 and a2 in SciPy's sos convention.
- `Slot(valid, swap, ovr, sat, data)`: the sample slot; `data` a signed int in the internal format.
- `Section(params, input_frac_w)`: cycle model of one `opah_biquad`. `reset()`;
  `step(slot_in, shadow, flush) -> (slot_out, sat_set)` gives the outgoing slot registered at the
  edge and the saturation set pulse of that cycle.
- `section_filter(params, coefs, samples, input_frac_w=0) -> (outputs, clamped)`: sample level.
- `Block(params)`: cycle model of `opah_shaper`. `step(pins) -> outputs`: `pins` a dict with the
  input port names, the result a dict with the output port names as they are in that cycle (flop
  outputs after the edge that starts the cycle; reset values while rst_n is low).
- `frame_bits(params, coefsets) -> list[int]`: the serial frame in send order.

`shaper/model/reference.py`: `sosfilt_reference(params, coefsets, samples)` (float64 `sosfilt`, quantized
coefficients c / 2^COEF_FRAC, zero initial state), `quantize_sos(params, sos)`, and
`error_bound(params, coefsets)` (the specification's worst-case internal error, in output LSB).

## The shaper's top-level vector format

The companion blocks follow the same conventions; their field lists are in `<block>/model/README.md`.

One text file per case, `<case>.vec`. Lines starting with `#` are comments (the first names the
generator). Each other line is one clock cycle: 21 hexadecimal fields separated by one space,
signed fields as two's complement at their port width:

```
rst_n adc_valid adc_data adc_ovr coef_load coef_data coef_commit flush status_clear
trig_threshold trig_hysteresis trig_negative
out_valid out_data out_ovr out_sat trig_pulse coef_busy coef_error coef_sdo sat_sticky
```

The first 12 are driven just after the rising edge that starts the cycle; the last 9 are the
expected outputs in that cycle, sampled just before the next rising edge.

With `+reset_pulses` (the `reset_pulse` case) the top bench plays each one-cycle reset of the
vectors (a row with `rst_n` 0 between rows with 1) as a pulse that takes no clock edge: `rst_n`
falls 2 ns after the falling edge of the next cycle and rises 5 to 15 ns later, so it is high at
every rising edge. Under the specification's release timing both give the same pins; the reset
row's outputs are compared in the middle of the pulse.

Cases with one stable coefficient set and no reset, flush or swap after the first sample also
write `<case>.ref`: one line per output sample, in output order, with the float64 `sosfilt` value
and a 1 or 0 telling whether the accuracy target applies to it (0 when the sample was clamped).

`shaper/top/accuracy.py` judges every `.ref` case on the block's own outputs: it fails above
2 LSB and above the specification's bound 0.5 + E. A case named in `TOP_ACCURACY_KNOWN_MISSED`
(`shaper/top/bench.mk`) is a known missed target, listed in the README's known issues; at present
`rc6_tau20us`, a filter whose bound is above 2 LSB. Above 2 LSB such a case prints `KNOWN ISSUE
top/<case>: ...` and does not fail, and its figure is printed after the summary's largest error
instead of in it; at or under 2 LSB it fails, because the known issue is gone and the case must
leave the list. The bound still applies to it, and a listed name that is not a case of the run, or
a listed case without a `.ref`, fails. The vector generator holds the model to the bound on every
`.ref` case and to 2 LSB where the bound guarantees it (0.5 + E at most 2 LSB).

## Coverage

`make coverage` (`tests/coverage.mk`) covers every block of `BLOCKS` in turn (`make
coverage-block-<b>` one block, `make coverage-report-block-<b>` reports its last run again). It
rebuilds the block's benches into `$(BUILD)/coverage/<b>/benches` with Verilator `--coverage-line
--coverage-user --coverage-per-instance`, those that compile the whole RTL also with
`--coverage-toggle`, runs each on its usual seed with its own data file
(`$(BUILD)/coverage/<b>/dat/<run>.dat`) and reports on the files of the block's file list
(`rtl/opah_<b>.f`), per file and in total; a shared unit counts in every block that lists it. A
block fails when a bench fails, a data file is missing, lines or branches are below the
specification's 90 %, flop bit toggles below 90 %, or a cover point of its test plan is never hit.

A block takes part through `tests/<b>/coverage.mk` (its variables described in `coverage.mk`):
`<b>_COV_RTL_BENCHES` and `<b>_COV_UNIT_BENCHES` (built with and without the cover modules
`<b>_COV_PLAN_SRC` and toggle coverage), `<b>_COV_RUNS`, `<b>_COV_RUN_GROUPS`, `<b>_COV_TOGGLE_RUNS`,
`<b>_COV_PLAN_POINTS` and `<b>_COV_EXCLUSIONS`; each bench run passes `$(call bench_cov_file,<run>)`.

- Lines: the `DA` records of `verilator_coverage --write-info` for the block's files, that is
  every source line carrying a coverage point in some build, hit if any instance in any run
  reached it. The runs are merged without their toggle points, which would give every signal's
  declaration a line record.
- Branches: every arm point in the merged data, read from the data file itself (the lcov `BRDA`
  records list only lines with more than one point): Verilator's branch points (if and its
  implicit else, `?:`) and its line points on if, else-if, else and case arms; one per source
  position, hit if any instance in any run took it.
- Flop bit toggles: the flop bits are the outputs of every flop cell that Yosys (`read_slang`,
  `proc`, `flatten`) finds in the block at its default parameters, named by instance path and
  the signal its always_ff assigns; every such bit must have exactly one Verilator toggle point
  pair in the block top's instance, or the run fails. Only the toggle runs count (the shaper's:
  the top bench's default-parameter cases; the unit benches and the reduced set do not). Verilator
  counts from a zero copy of each signal, so the random start state and the first reset can add a
  rise and a fall the design never made: a bit counts as toggled when one run shows it rising at
  least twice and falling at least twice. Combinational nets are not measured.
- Verilator puts no line point on continuous assignments or generate structure, and none on code
  that no build elaborates: `opah_booth_pp`, `opah_csa_3to2` and `opah_shaper` carry none, and
  have no flops, so the figures say nothing about them. Expression coverage is not run.
- Cover points: the test plan's list, each mapped to one cover property in
  `shaper/coverage.mk`. The sections' swap and clamp points and the status_clear race must be hit
  in every bound instance (every section of the top cascade, every sticky bank, the unit benches),
  the others in at least one. The default and reduced top builds share instance names, so their
  counts add up. The points that no checker has (the commit wrong-count classes, trigger fired,
  re-armed and suppressed while disarmed, status_clear racing a set) are cover modules in
  `shaper/checkers/`, bound only into the coverage builds of the benches that compile the whole
  RTL.
- Exclusions: `shaper/coverage_exclusions.txt`, a line range or a flop bit pattern and its reason
  each; an exclusion that matches no line or no flop bit fails the run. The only one: the constant
  functions of `opah_csa_tree`, which run at elaboration only. No flop bit is excluded: the top
  case `coef_extremes` loads every coefficient word at -4 and just under +4 by turns and swings the
  discriminator settings between their range ends, which moves the coefficient and setting bits
  that the other cases leave still.

Last run of the shaper (`make coverage JOBS=3 COV_JOBS=2`; 13 builds, 23 runs, 10 minutes on
an 8-core machine shared with a layout run, load average above 20): lines 100.0%
(158/158), branches 100.0% (78/78), flop bit toggles 100.0% (1397/1397 over the 8 default-parameter
top cases), cover points 16/16, 17 points on 22 lines excluded. Toggle coverage costs the top
bench most: its coverage build took 2m14s instead of 1m04s and a case ran 5.5 s instead of 0.2 s
(random case). Target: 90% lines, 90% branches, 90% flop bits, every cover point.
