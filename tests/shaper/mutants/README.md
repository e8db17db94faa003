# Mutants

`make mutants` plants 30 one-line faults in the RTL, one at a time, each in its own copy of `rtl/`
under `$(BUILD)/mutants/<id>/rtl`, and runs the bench that must catch it. The faults are deliberate
test bugs; `rtl/` itself is never changed.

| file | what |
|---|---|
| `mutants.tsv` | the table: id, file, line, class, old text, new text, the make target that catches it, a note |
| `draw_lines.sh` | lists the candidate lines, splits them into control and datapath, draws 15 + 15 |
| `run_mutants.sh` | applies each row to a copy, runs its target, reports killed / equivalent / survived / invalid |
| `m25_default.eqy`, `m25_reduced.eqy` | eqy proofs that mutant m25 is equivalent to the unmutated cell |
| `mutants.mk` | the `mutants` target |

## How the lines were drawn

`draw_lines.sh` was run once on the RTL of 2026-12-18 with the seed text
`opah-shaper mutants 2026-12-18` (`shuf --random-source`). Candidates are the run-time statement
lines of `rtl/*.sv`: assign statements, blocking and non-blocking assignments, and procedural
if / else-if conditions. Comments, declarations, ports, `end`, constant functions, generate
conditions, enum members, the `if (!rst_n)` reset branch and the `unused_*` lint sinks are left out.
Every line of the arithmetic leaves (`opah_booth_pp`, `opah_csa_3to2`, `opah_csa_tree`) is
datapath; elsewhere a condition, or an assignment to a flag, enable, counter or state bit, is
control, and an assignment carrying a sample, coefficient, level or sum is datapath. That gave 89
control and 89 datapath candidates, of which 15 each were drawn. The fault on each drawn line is a
plausible one-line bug for it: wrong operator, operand, bit, constant, enable or reset value.

The table is the record of that draw. If the RTL changes, `run_mutants.sh` reports a row whose old
text is no longer on its line as a mismatch, and the target fails until the table is redrawn.

## How a row is judged

- **killed**: the target failed at run time: a `$fatal` on a mismatch or on the cycle watchdog, an
  assertion of a bound checker, or a failed measurement.
- **equivalent**: the row's eqy proofs (`<id>_*.eqy`) show the mutant equal to the unmutated unit.
- **survived**: the target passed on the mutant; the run fails.
- **invalid**: a build error, a time-out (15 minutes per run by default), or a failure with none of
  the run-time signs above; the run fails. A build error or a time-out is never a kill.

Before the mutants, every target in the table runs once on the unmutated `rtl/`; a target that
fails there cannot kill anything, and the run fails. The model's vectors are generated once into
`$(BUILD)/mutants/vectors*` and shared, as they do not depend on the RTL. Mutants run four at a
time with two make jobs each (`MUTANT_PARALLEL`, `MUTANT_MAKE_JOBS`, `MUTANT_TIMEOUT` change that).
`make mutants` needs Verilator, Python, Yosys and eqy on PATH.

## Results as last run

`make mutants` on 2026-12-18, 8 cores: 13 minutes on an otherwise idle machine, 22 minutes with
other builds sharing it (same results both times):

| result | count | rows |
|---|---|---|
| killed | 29 | all but m25: test-biquad 10, test-stages 8, test-arith 7, test-loader 2, test-disc 2; m16 and m28 by a bound checker's assertion, the rest by the bench's own comparison |
| equivalent | 1 | m25 |
| survived | 0 | |
| invalid | 0 | |

`30 passed, 0 failed`. No row is waived.

m25 (`opah_csa_3to2.sv` line 17) plants a carry in the WIDTH 1 branch of the 3:2 cell. The block
builds the cell only inside `opah_csa_tree`, at WIDTH = ACC_W, which is at least 11 at any legal
parameter set, so that branch is never elaborated in the block. eqy proves the faulted and the
unmutated cell equal at WIDTH 57 (the default ACC_W) and 26 (the reduced ACC_W); the same proof at
WIDTH 1, where the fault is live, reports the cell not equivalent (run once, outside
`make mutants`), so the proof is not vacuous. No bench builds the cell at
WIDTH 1, which the specification does not describe on its own.
