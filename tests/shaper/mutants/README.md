# Shaper mutants

30 one-line faults planted in the shaper's RTL, one at a time, each in its own copy of `rtl/`
under `$(BUILD)/mutants/shaper/<id>/rtl`. The faults are deliberate test bugs; `rtl/` itself is
never changed. The runner, the make targets and the rules that judge a run are shared by every
block and described in `tests/mutants/README.md`.

| file | what |
|---|---|
| `mutants.tsv` | the table: id, file, line, class, old text, new text, test (the make target that catches it in `make mutants`), top (what the top-level bench `test-top` does with it), note |
| `m25_default.eqy`, `m25_reduced.eqy` | eqy proofs that mutant m25 is equivalent to the unmutated cell |

| target | in CI | runs |
|---|---|---|
| `make mutants` (or `make mutants-block-shaper`) | yes | each row against the bench in its `test` column, four at once, two Verilator jobs each |
| `make mutants-top` (or `make mutants-top-block-shaper`) | no | each of the 30 rows against `test-top` (every case of its lists at the default and the reduced set, every checker bound), two at once, three Verilator jobs each, checked against the `top` column |

## How the lines were drawn

`tests/mutants/draw_lines.sh shaper draw 'opah-shaper mutants 2026-12-18'` was run once on the RTL
of 2026-12-18 (then as a shaper-only script listing `rtl/*.sv`; the block-generic script lists the
files of `rtl/opah_shaper.f` in name order and draws the same 30 lines). That gave 89 control and
89 datapath candidates, of which 15 each were drawn. The fault on each drawn line is a plausible
one-line bug for it: wrong operator, operand, bit, constant, enable or reset value. If the RTL
changes, a row whose old text is no longer on its line is reported as a mismatch, and both targets
fail until the table is redrawn.

## Results as last run

Last run at the default GUARD_W 17 (ACC_W 62), 2026-12-19: `make mutants-block-shaper JOBS=2`,
8 cores shared with other builds and a layout run (load average about 10), 2 min 31 s for the five
baselines and the 30 mutants (5 s to 48 s per mutant), with the results in the table below; m25's
two eqy proofs (WIDTH 62 and 26) both proved. `make mutants-top JOBS=2`, at GUARD_W 17 on the same
day, niced beside a layout run, about 20 minutes: 28 killed by a pin mismatch against the model's
vectors, m21 and m25 reaching no pin, as the `top` column says (the same counts as at GUARD_W 12,
below).

The runs at GUARD_W 12, all on 2026-12-19, 8 cores shared with a layout run and other builds (load
average 11 to 30), with the Verilator builds going through ccache (one cache per `BUILD`; most of a
mutant's generated C++ is the same as its neighbours'). `make mutants BUILD=build/s3/cold`, right
after `make mutants-top` in the same fresh `BUILD`: 2 min 55 s for the five baselines and the 30
mutants (7 s to 36 s per mutant). Two earlier runs without ccache, at load 20 to 26, took 15 min
58 s and 17 min 34 s, with the same results:

| result | count | rows |
|---|---|---|
| killed | 29 | all but m25: test-biquad 10, test-stages 8, test-arith 7, test-loader 2, test-disc 2 |
| equivalent | 1 | m25 |
| survived | 0 | |
| invalid | 0 | |

No row is waived. readout, trapezoid and cfd are reported as not run: they have no table yet.

`make mutants-top BUILD=build/s3/cold`, JOBS=3, two mutants at once, from an empty cache:
10 min 16 s for the baseline and the 30 mutants (22 s to 53 s per mutant; the unmutated
`test-top` alone took 36 s without ccache). Runs without ccache took 32 min 20 s (assertions
still stopping the simulation) and 34 min 12 s (same results as below); one run took 27 min 21 s
and failed, as it must, when the builds of m29 and m30 were ended by a SIGTERM from outside the
run (reported invalid, never killed; both were killed when run again alone). The results:

| top column | count | rows |
|---|---|---|
| killed | 28 | every row but m21 and m25, each by a pin mismatch against the model's vectors; the first pin to differ: out_data 11, sat_sticky 5, out_valid 4, coef_busy 2, trig_pulse 2, out_ovr, out_sat, coef_error and coef_sdo 1 each |
| no pin | 2 | m21, m25: the faulted branch is never elaborated in the block (the reason is in the table); neither the pins nor any bound checker react |

Every mutant that can reach a pin is killed by the top bench's own comparison of the pins, so no
top-level case or check was added: the scoreboard compares all nine outputs in every cycle,
out_data included while out_valid is low. With assertions stopping the simulation (as in
`make test`), 21 of the 28 are stopped first by a bound checker's assertion (biquad checker 16,
reset synchronizer checker 2, shaper checker, output stage checker and discriminator checker 1
each), the other 7 by the scoreboard; `make mutants-top` lets the cases run on so that the pins
decide.

m25 (`opah_csa_3to2.sv` line 17) plants a carry in the WIDTH 1 branch of the 3:2 cell. The block
builds the cell only inside `opah_csa_tree`, at WIDTH = ACC_W, which is at least 11 at any legal
parameter set, so that branch is never elaborated in the block. eqy proves the faulted and the
unmutated cell equal at WIDTH 62 (the default ACC_W) and 26 (the reduced ACC_W); the same proof at
WIDTH 1, where the fault is live, reports the cell not equivalent (run once, outside
`make mutants`), so the proof is not vacuous. No bench builds the cell at WIDTH 1, which the
specification does not describe on its own. m21 (`opah_csa_tree.sv` line 82) is in the branch for
a tree of one or two rows, which only the arithmetic bench's standalone trees have: `test-arith`
kills it, and no pin of the block can show it.
