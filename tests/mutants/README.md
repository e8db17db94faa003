# Mutant runner

The mutants are deliberate test bugs: one-line faults planted in a copy of `rtl/` to show that a
bench catches them. `rtl/` itself is never changed. Each block keeps its own table in
`tests/<block>/mutants/mutants.tsv` (with any eqy proofs of its equivalent rows beside it and a
README with its results); the runner and the make targets here are shared by every block.

| file | what |
|---|---|
| `run_mutants.sh` | runs one block's table: applies each row to its own copy of `rtl/`, runs the row's make target (or the row's eqy proofs) on the copy; with `--top`, runs every row against the block's top-level bench instead |
| `mutants.mk` | the make targets below and the list of blocks that have no table yet |
| `draw_lines.sh` | lists a block's candidate lines (the files of `rtl/opah_<block>.f`), splits them into control and datapath, draws 15 of each with a seed text |

## Targets

| target | in CI | what |
|---|---|---|
| `make mutants` | yes | every block of `BLOCKS`: each row against the bench in its `test` column |
| `make mutants-block-<block>` | | one block, the same run |
| `make mutants-top` | no | every block: each row against the block's top-level bench, checked against its `top` column |
| `make mutants-top-block-<block>` | | one block, the same run |

A block of `BLOCKS` with no table fails both targets unless it is listed in `MUTANTS_PENDING`
(`mutants.mk`); a listed block is reported as `NOT RUN`, and a listed block that has a table fails
until it is taken off the list. Listed now: readout, trapezoid and cfd, which have no table yet.

## The table

One row per mutant, tab-separated, 30 rows, 15 control and 15 datapath:

| column | what |
|---|---|
| `id` | unique name, `m01` to `m30` |
| `file`, `line` | where the fault goes |
| `class` | `control` or `datapath` |
| `old`, `new` | the text replaced, which must occur exactly once on that line, and its replacement |
| `test` | the make target that must fail on the mutant in `make mutants`; `equivalent` (the row's `<id>_*.eqy` proofs must pass) or `waived` (at most two per block, the note gives the reason) |
| `top` | `killed`: the top-level bench's comparison of the pins against the model fails on the mutant; or `no pin: <reason>`: why no pin can show the fault |
| `note` | what the fault does |

## How a run is judged

`make mutants`, per row:

- **killed**: the target failed at run time: a `$fatal` on a mismatch or on the cycle watchdog, an
  assertion of a bound checker, or a failed measurement.
- **equivalent**: the row's eqy proofs show the mutant equal to the unmutated unit.
- **survived**: the target passed on the mutant; the run fails.
- **invalid**: a build error, a time-out (`MUTANT_TIMEOUT`, 900 s per make run), or a failure with
  none of the run-time signs above; the run fails. A build error or a time-out is never a kill.
- **mismatch**: the row's old text is no longer on its line (the RTL moved); the run fails until
  the table is redrawn.

`make mutants-top`, per row: the top bench runs with assertions that report but do not stop the
simulation (`+verilator+error+limit`), so every case runs to its end and the log shows whether the
pins differ as well. The row passes when the run agrees with its `top` column:

- **killed**: the pins differ (the scoreboard's `MISMATCH`, the meter's `TARGET ERROR`, a latency,
  throughput or accuracy failure) and the column says `killed`.
- **missed**: the pins agree with the model and the column says `no pin: ...`; the result says
  whether a bound checker's assertion still fired.
- **survived**: the column says `killed` but the pins agree (a checker may have fired); the run
  fails.
- **disagrees**: the column says `no pin: ...` but the pins differ; the run fails.

Before the mutants, every target used runs once on the unmutated `rtl/`; a target that fails there
(or, against the top bench, fires an assertion) cannot kill anything, and the run fails.

Each mutant runs in `$(BUILD)/mutants/<block>/<id>/` (`<block>-top/<id>/` for `mutants-top`) with
`BUILD` pointing there and every make variable whose name ends in `RTL_DIR` pointing at the copy:
a bench that compiles RTL reads it from `$(RTL_DIR)` or from such a variable. `make mutants` runs
four mutants at once with two Verilator jobs each (`MUTANT_PARALLEL`, `MUTANT_MAKE_JOBS`);
`make mutants-top` two at once with three each (`MUTANT_TOP_PARALLEL`, `MUTANT_TOP_MAKE_JOBS`).
Both need Verilator, Python, Yosys and eqy on PATH.

## Drawing a new block's lines

`tests/mutants/draw_lines.sh <block> list` lists the candidates; `draw_lines.sh <block> draw
'<seed text>'` draws 15 control and 15 datapath lines (`shuf --random-source`). Run it once, write
the seed text into the table's header, and pick for each line a plausible one-line bug. Candidates
are the run-time statement lines: assign statements, blocking and non-blocking assignments and
procedural if / else-if conditions; comments, declarations, ports, `end`, constant functions,
generate conditions, enum members, the `if (!rst_n)` reset branch and the `unused_*` lint sinks are
left out. Every line of the arithmetic leaves (`opah_booth_pp`, `opah_csa_3to2`, `opah_csa_tree`)
is datapath; elsewhere a condition, or an assignment to a flag, enable, counter or state bit, is
control, and an assignment carrying a sample, coefficient, level or sum is datapath (the name
patterns are in the script).
