# Formal proofs of the baseline restorer

SymbiYosys proofs of the five properties of doc/baseline.rst (Verification plan, Proofs), written
from the specification. `make formal` runs them with the other blocks' proofs, in parallel
(`FORMAL_JOBS`), and fails unless every one ends PASS; `make formal-run-baseline/<proof>` runs one
(log in `$(BUILD)/formal/baseline/<proof>.log`); `make formal-slow` runs the slow one.

Every proof is complete: k-induction (smtbmc, `mode prove`, depth given) or abc pdr (`mode prove`,
complete without a depth), never a bounded check alone. A cover task (`mode cover`) passes only when
every cover statement of its harness is reached within its depth; it shows that the cases the proof
speaks of occur. The design is read with `read_slang` from `rtl/opah_baseline.f` plus the harness;
the harness instantiates the top or the unit, keeps its own history registers, its own model and,
for the window, its own copy of the admitted samples, and asserts one expression per clock
(immediate assertions, no `|->` or `##`). Its first proof step is forced into reset; the design's
flops start unconstrained, so the base case shows that reset clears them. Asynchronous resets are
modelled by `async2sync` (a reset acts in the cycle rst_n is low). At every size proven here the
window's RAM is the flop array (`opah_ram_flop_array`, 4,096 bits or fewer): no macro model is read.

In the whole-block harnesses the pins of cycle t are *registered* when rst_n was high in cycles
t - 2, t - 1 and t (the reset synchronizer's release seen from the pin: the specification's cycle
r+1 is the first); the first registered cycle after a reset and every registered flush cycle is a
*capture*, and the harness clamps the captured pins itself (G = min(pre_guard, PRE_GUARD_MAX),
N = min(avg_log2, AVG_LOG2_MAX)).

Parameter sets: "reduced" is the Makefile's `baseline_REDUCED` (DATA_W 8, AVG_LOG2_MAX 3,
PRE_GUARD_MAX 3, HOLD_MAX 15, SHUT_LIMIT 32: S_W 11, a ring of 8 samples in 4 words of 16 bits,
SHUT_W 5); "tiny" for the top is DATA_W 4, AVG_LOG2_MAX 2, PRE_GUARD_MAX 1, HOLD_MAX 1,
SHUT_LIMIT 3 (S_W 6); "wide" is DATA_W 4, AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3,
SHUT_LIMIT 8. The tiny and wide limits are the smallest legal ones (the larger of HOLD_MAX + 2 and
PRE_GUARD_MAX + 1), so that a restart comes after few samples.

The shut-limit restart is reachable in every top task: the pdr proofs are unbounded, so each
covers the traces with restarts (a full window, then SHUT_LIMIT refused samples in a row); the
cover tasks at the tiny set reach one within their 24 steps (latency.cover_tiny:
c_out_after_shut_restart, step 9; restored_ok.cover_tiny: c_restored_after_shut_restart, step 12).
running_sum drives the window's restart input freely, so a restart can come in any clock.

## Proofs in `make formal`

Times are wall-clock seconds of the last run, all tasks through `make formal-run-baseline/<proof>`
two at a time (`make -j2`) on 8 cores shared with other builds (load average about 7 to 9); the
twenty-one tasks of the main list took 118 s together. restored_ok.reduced took 92 s beside
running_sum.reduced and 21 to 22 s alone; running_sum.a4 took 245 s alone at a load of about 7
(118 s in an earlier run with less).
"Faults" names the planted faults (table below) the task was run against.

| proof | unit, parameters | property | depth, engine | time | result | faults |
|---|---|---|---|---|---|---|
| latency.reduced | opah_baseline, reduced; pins only (a cover reads the restart by name) | a_out_valid_latency: out_valid in cycle c exactly when the harness's expected pipeline has a sample due in c: a sample taken on the pins of t (registered, in_valid, no flush) is due in t + G + 3, G the capture of t's own pins if t is a capture, else the last capture; a registered flush on the pins of f drops every sample due from f + 2 on (the samples of f - 1 - G .. f); rst_n low drops every sample in flight. So out_valid follows in_valid by exactly G + 3 when rst_n is high in t - 2 .. t + G + 3 and flush low in t .. t + G + 1, and never otherwise. Also a_out_trig_latency (out_trig is that sample's in_trig), a_flags_with_valid (out_trig, out_admitted, restored_ok only with out_valid), a_restored_with_baseline, a_outputs_quiet_in_reset (every output 0 while rst_n is low in any of c - 3 .. c), a_out_holds (out_data and out_sat unchanged while out_valid is low), a_config_error_sticky and a_sat_sticky (flag(c) = set(c) or (flag(c - 1) and not status_clear(c - 2)), set from the pins of c - 2 for a clamped capture, from out_valid and out_sat of c for saturation). A shut-limit restart drops nothing, so it changes none of these | abc pdr | 3 | PASS | L1-L11 |
| latency.tiny | opah_baseline, tiny | as above | abc pdr | 2 | PASS | L1-L11 |
| latency.wide | opah_baseline, DATA_W 4, AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3, SHUT_LIMIT 8 (G 0 .. 7, a ring of 16) | as above | abc pdr | 5 | PASS | L1, L4, L5, L7, L10 |
| latency.cover_tiny | as latency.tiny | reached: an output at G = PRE_GUARD_MAX; an output after a flush dropped a sample in flight; a reset with samples in flight; out_trig; sat_sticky; config_error; an output after a capture changed G; an output after a shut-limit restart with samples in flight (the gate's `gate_window_restart_s1` read by name) | cover 24, smtbmc yices | 4 | PASS | |
| restored_ok.reduced | opah_baseline, reduced; pins, and the gate's restart by name | the harness counts out_admitted (one per admission of the window) since the last reset, capture or shut-limit restart, restarting the count at edge t + 3 for a capture on the pins of t (the window restarts at t + 2 and the outputs show the window of the clock before) and at edge c + 2 for `u_dut.u_gate.gate_window_restart_s1` high in clock c (N unchanged), with its own N from the captured pins. When the restart comes is the shut_bound proof's; the pins alone cannot tell it, as it follows the gate's self-gating. a_restored_ok_filled: restored_ok never high unless that count is at least 2^N; a_restored_ok_exact: restored_ok is out_valid with the count at 2^N or more; a_baseline_valid_exact: baseline_valid is the count at 2^N or more; a_restart_no_stale_admission: out_admitted low in cycles c + 1 .. c + G + 2 after a restart in clock c (the decision slot of c, the line's G entries and the restart's own slot: no sample decided before the restart reaches the window after it; G the harness's own capture; a capture ends the check) | abc pdr | 92 | PASS | L1-L11 |
| restored_ok.tiny | opah_baseline, tiny | as above | abc pdr | 3 | PASS | L1-L11 |
| restored_ok.wide | as latency.wide | as above | abc pdr | 19 | PASS | L1, L4, L5, L7, L10, L11 |
| restored_ok.cover_tiny | as restored_ok.tiny | reached: restored_ok at the first possible count with N >= 1; restored_ok after a flush restarted a full window; baseline_valid at N = AVG_LOG2_MAX; restored_ok after a shut-limit restart of a full window | cover 24, smtbmc yices | 3 | PASS | |
| shut_bound.reduced | opah_baseline_gate, DATA_W 8, AVG_LOG2_MAX 3, HOLD_MAX 15, SHUT_LIMIT 32 (the reduced set); ports only | the harness keeps its own trigger-hold count (loaded with the slot's H at every trigger, counting down otherwise, 0 at reset and flush) and counts the valid slots refused (admit low) with no trigger, no flush and outside its trigger's hold, in a row: a flush, a trigger or an admitted sample ends the row; an empty slot or a refusal inside a trigger's hold leaves it; the restart does not end it. a_row_bound: the row never exceeds SHUT_LIMIT; a_restart_exact: gate_window_restart_s1 exactly when the slot is counted and the row before it is SHUT_LIMIT - 1 (so never in a flush clock, never with a trigger, never inside a trigger's hold); a_admit_after_restart: from a restart until a valid slot, a trigger or a flush, a valid slot without a trigger and no flush is admitted (the hold is cleared). Inputs free: the slot (valid, trig, data), flush, T and H in every clock (H at most HOLD_MAX, as the settings clamp it; the properties hold with H changing anywhere, so the proof does not need it stable between flushes), full and the baseline; one assumption, the window's side of a restart: full is low from a restart until the next valid slot, trigger or flush (the window is empty after the restart, running_sum's a_full_exact with the restart input, and no sample decided before it is admitted after it, restored_ok's a_restart_no_stale_admission) | abc pdr | 7 | PASS | B1-B9, L11 |
| shut_bound.limit17 | as above, SHUT_LIMIT 17 (HOLD_MAX + 2, the smallest legal limit) | as above | abc pdr | 2 | PASS | B1-B9 |
| shut_bound.small | as above, DATA_W 4, AVG_LOG2_MAX 1, HOLD_MAX 1, SHUT_LIMIT 3 | as above | abc pdr | 1 | PASS | B1-B9, L11 |
| shut_bound.cover_reduced | as shut_bound.reduced | reached: a restart by a self-gating sample and by a held one (step 32); a restart whose row has an empty slot inside; a restart after a trigger's hold of HOLD_MAX refused to its last clock (step 48); a flush at the limit (no restart); an admission after a restart | cover 56, smtbmc yices | 6 | PASS | |
| shut_bound.cover_limit17 | as shut_bound.limit17 | as above (restart at step 17, after a trigger's hold of 15 at step 33) | cover 40, smtbmc yices | 3 | PASS | |
| shut_bound.cover_small | as shut_bound.small | as above | cover 16, smtbmc yices | 2 | PASS | |
| running_sum.reduced | opah_baseline_window, DATA_W 8, AVG_LOG2_MAX 3 (the reduced set); reads the window's registers and the flop array by name (lemmas) | the harness keeps the last 2^A admitted samples (an admission: admit with no restart in the clock) and their count K since the restart or reset; input_all_flush_s1 and gate_window_restart_s1 are free and either restarts the harness's window. a_sum_exact: S equals the plain sum of the last min(K, 2^N) of them in every clock; a_baseline_exact: b = that sum times 2^(A-N); a_full_exact: full = K >= 2^N; a_read_not_written: the RAM never reads the address written in the same clock. Inputs free but for the block's rules: N in 0 .. A, changed only in the clock after a restart or while nothing was admitted since the reset or restart (the reset capture). Lemmas: the window's pointer is the harness's; history 1 and 2 the last two admitted samples; the combining register the last sample after an even admission; every complete word of the ring holds its two samples; for N >= 2 the RAM's read data (the clock after a read), the read register and the odd register hold the leaving samples of the next admissions | 5, smtbmc bitwuzla | 38 | PASS | R1-R8 |
| running_sum.a2 | as above, DATA_W 4, AVG_LOG2_MAX 2 (N = 2 the largest: the first read at the fill's start) | as above | 5, smtbmc bitwuzla | 5 | PASS | R1-R8 |
| running_sum.a1 | as above, DATA_W 4, AVG_LOG2_MAX 1 (one RAM word; the history registers alone) | as above | 5, smtbmc bitwuzla | 2 | PASS | R1-R8 |
| saturation.reduced | opah_baseline_restore, DATA_W 8, AVG_LOG2_MAX 3; pins of the unit only | for every x, every S_W-bit baseline word b and full flag of the decision slot: a_out_no_wrap: out_data is, with full, min(max(q, MIN), MAX), q = floor((x 2^A + 2^(A-1) - b) / 2^A) in the harness's 64-bit arithmetic, and x without full; loaded only with out_valid (a valid slot, no flush), held otherwise; a_out_sat_exact: out_sat exactly when full and q was clamped; a_out_valid, a_out_trig, a_out_admitted, a_restored_ok, a_baseline_valid, a_baseline_value: the specification's output table; a_sat_set: the sticky's set is a loaded saturated sample; a_restore_reset: every output 0 in reset | 3, smtbmc bitwuzla | 2 | PASS | S1-S4 |
| saturation.default | as above, DATA_W 16, AVG_LOG2_MAX 10 (the default set) | as above | 3, smtbmc bitwuzla | 2 | PASS | S1-S4 |
| saturation.tiny | as above, DATA_W 4, AVG_LOG2_MAX 1 (the rounding constant 2^0) | as above | 3, smtbmc bitwuzla | 2 | PASS | S1-S4 |
| saturation.wide_frac | as above, DATA_W 4, AVG_LOG2_MAX 12 (the most fraction bits) | as above | 3, smtbmc bitwuzla | 1 | PASS | S1-S4 |

## Slow proof (`make formal-slow`)

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| running_sum.a4 | opah_baseline_window, DATA_W 8, AVG_LOG2_MAX 4 (16 samples, 8 words of 16 bits), lemmas | as running_sum.reduced | 2, smtbmc bitwuzla | 245 | PASS |

Tried and not kept: running_sum without lemmas by abc pdr at DATA_W 3 and at DATA_W 4,
AVG_LOG2_MAX 2 did not finish in 600 s; with the lemmas, smtbmc yices at depth 2 and 3 did not
finish the induction step of the reduced set in 600 s (bitwuzla takes 20 to 28 s). At depth 2
the main tasks pass as well, but faults R3 to R6 end UNKNOWN instead of FAIL; depth 5 lets the
base case reach them. running_sum.a4 stays at depth 2. The default window (1,024 samples in two
macro tiles) was not tried: no proof reads the macro model, and the reduced ring of 16 already
takes two to four minutes; the window bench covers it (test-baseline-window).

## Names read by name

A renamed signal makes a proof fail at elaboration, never pass.

- running_sum, the RAM's ports: `u_dut.u_ram.wr_en`, `.wr_addr`, `.rd_en`, `.rd_addr`.
- running_sum lemmas: `u_dut.window_wr_ptr_q`, `window_full_q`, `window_hist1_q`,
  `window_hist2_q`, `window_comb_q`, `window_odd_q`, `window_rd_pending_q`, `window_rd_word_q`,
  `u_dut.u_ram.rd_data`, `u_dut.u_ram.g_flops.u_flop_array.ram_read_words`.
- restored_ok: the gate's restart, `u_dut.u_gate.gate_window_restart_s1` (the port of the gate
  instance), for its count and a_restart_no_stale_admission; latency reads it for the cover point
  c_out_after_shut_restart only; their other properties read pins only. saturation and shut_bound
  read their unit's ports only.

## Concurrent SVA twins (tests/baseline/checkers/opah_baseline_checker.sv)

The top checker is bound into every opah_baseline (opah_baseline_binds.sv) and reads pins and the
gate's restart.
It runs in every case of test-baseline-top at both parameter sets.

| proof assertion | SVA twin | difference |
|---|---|---|
| latency: a_out_valid_latency, a_out_trig_latency | a_out_valid_latency, a_out_trig_latency | none: the same expected pipeline from the pins |
| latency: a_flags_with_valid, a_restored_with_baseline | a_flags_with_valid, a_restored_with_baseline | none |
| latency: a_outputs_quiet_in_reset | a_outputs_quiet_in_reset | none |
| latency: a_out_holds | a_out_holds | the checker skips the first cycle with rst_n high after a low, as the proof does |
| latency: a_config_error_sticky, a_sat_sticky | a_config_error_sticky, a_sat_sticky | none: the same pin formulas |
| restored_ok: a_restored_ok_filled, a_restored_ok_exact, a_baseline_valid_exact | a_restored_ok_filled, a_restored_ok_exact, a_baseline_valid_exact | none: the checker counts out_admitted the same way, restarting at the gate's restart as the proof does |
| restored_ok: a_restart_no_stale_admission | a_restart_drops_no_admission | the checker looks at the decision slot of the restart clock only (cycle c + 1); the proof at the G + 2 cycles c + 1 .. c + G + 2 |
| shut_bound: a_row_bound, a_restart_exact, a_admit_after_restart | the gate checker's (opah_baseline_gate_checker.sv) a_shut_bound, a_restart_at_limit with a_no_restart_in_flush, a_admit_after_restart | the same row and trigger-hold count from the unit's ports; the checker runs in the gate bench with the bench's window, so it needs no assumption on full; it also checks the shut counter by name (a_shut_count_table). Read, not run here |
| running_sum: a_sum_exact, a_baseline_exact, a_full_exact | a_baseline_value_sum, a_baseline_valid_exact, a_window_plain_sum | the proof is on the window unit; the checker rebuilds the window at the top's pins: the admitted sample's x from its in_data (the expected pipeline), a queue of the last 2^N and their sum, and asserts baseline_value = sum 2^(A-N) and baseline_valid = K >= 2^N (a_window_plain_sum checks its running sum against a plain sum over the queue). It runs at the default set too, where the window is in macro tiles. The window's checker (opah_baseline_window_checker.sv) checks S at the unit |
| running_sum: a_read_not_written | opah_ram_1r1w_checker.sv a_no_same_address_read (tests/readout/checkers, bound by opah_ram_1r1w_bind.sv) | none |
| saturation: a_out_no_wrap, a_out_sat_exact | a_out_no_wrap, a_out_sat_exact | the proof is on the restore unit for every b; the checker at the top's pins with x from the expected pipeline and b = baseline_value of the output's cycle (the b it was restored with), in 64-bit arithmetic |

The twins were run against planted faults in the top bench with `+checkers_only`
(`make test-baseline-top BASELINE_TOP_RTL_DIR=<copy> BASELINE_TOP_BUILD=<folder>
BASELINE_TOP_RUNFLAGS=+checkers_only`): S2 fired a_out_no_wrap, L8 a_flags_with_valid, L6
a_sat_sticky; for L3 and L5 a unit checker fired first (the guard's a_decision_slot, the window's
a_full) and ended the run.

## Planted faults

Each fault is one line changed in a copy of rtl/ outside the repository (never in rtl/; the copies
are not kept), run with `sby` from a folder whose `rtl/` is the copy and whose `formal/baseline/`
holds these sby files and harnesses. FAIL: a counterexample; UNKNOWN: the induction step fails and
the base case is too short to reach the fault, never a pass (`make formal` counts it as
a failure); PASS: not caught (reason given).

Top proofs (latency.reduced, latency.tiny, restored_ok.reduced, restored_ok.tiny; L1, L4, L5, L7
and L10 also on the two wide tasks, L11 on restored_ok.wide, with the same results):

| id | fault (one line) | latency | restored_ok | failing assertions |
|---|---|---|---|---|
| L1 | guard: the tap one entry early (`== G_W'(entry)` for `entry + 1`) | FAIL | FAIL | a_out_valid_latency, a_out_trig_latency; a_restart_no_stale_admission (the first admission after a restart comes out a clock early, inside the harness's G + 2 cycles) |
| L2 | input stage: a flush keeps the sample of its own clock (`in_valid & ~flush` to `in_valid`) | PASS | PASS | equivalent: the guard empties the line and s2 in the flush's s1 clock, so the sample never reaches the output or the window |
| L3 | guard: a flush keeps the decision slot (`guard_s2_valid_q <= guard_tap_valid` in the flush branch) | FAIL | PASS | a_out_valid_latency; the restore drops that slot's admission, so the count is unchanged |
| L4 | restore: restored_ok without full | FAIL | FAIL | a_restored_with_baseline; a_restored_ok_exact, a_restored_ok_filled |
| L5 | window: full one admission early (`window_fill_last - A'(1)`) | PASS | FAIL | a_baseline_valid_exact; latency does not look at full |
| L6 | sticky: the clear wins over a set (`(flags \| set) & ~clear`) | FAIL | PASS | a_config_error_sticky |
| L7 | settings: pre_guard clamped to PRE_GUARD_MAX - 1 | FAIL | FAIL | a_out_valid_latency, a_out_trig_latency; a_restart_no_stale_admission (as L1) |
| L8 | restore: out_trig not gated by the slot's valid and flush | FAIL | PASS | a_flags_with_valid, a_out_trig_latency |
| L9 | settings: no capture after reset (`settings_init_s1 \|` dropped) | FAIL | FAIL | a_config_error_sticky; a_baseline_valid_exact |
| L10 | top: the window never sees the gate's restart (`.gate_window_restart_s1(1'b0)` on the window) | PASS | FAIL | a_baseline_valid_exact, a_restored_ok_exact, a_restored_ok_filled; latency: the restart drops nothing, with or without it |
| L11 | gate: a restart at the limit whatever the slot's verdict (`gate_shut_refused_s1` to `input_gate_slot_s1.valid` in the restart), so an admitted sample restarts | PASS | FAIL | a_restart_no_stale_admission (the restart's own admitted slot reaches the window after it); shut_bound.reduced and .small: a_restart_exact |

Window proof (running_sum.reduced, .a2, .a1):

| id | fault (one line) | reduced | a2 | a1 | failing assertions |
|---|---|---|---|---|---|
| R1 | an even leaving sample from the read register's odd half | UNKNOWN | UNKNOWN | PASS | a_sum_exact, a_baseline_exact in the induction step (the base case of 5 steps does not reach a full window of N >= 2 that reads); AVG_LOG2_MAX 1 never takes x' from the RAM |
| R2 | the odd register loads at every even admission, full or not | PASS | PASS | PASS | equivalent: before the window is full x' is 0 and the odd register is loaded again at the next even admission of a full window before it is used |
| R3 | a restart keeps S | FAIL | FAIL | FAIL | a_sum_exact |
| R4 | the first read one admission late (`window_read_start = window_fill_last`) | FAIL | FAIL | PASS | lemma h_read_word_odd; a1 never reads |
| R5 | history 2 takes the new sample instead of history 1 | FAIL | FAIL | FAIL | lemma h_hist2 |
| R6 | an admission in a restart clock counts (`& ~window_restart_s1` dropped) | FAIL | FAIL | PASS | lemma h_pending_odd; at AVG_LOG2_MAX 1 the registers it touches are rewritten before they are used |
| R7 | the gate's restart ignored (`window_restart_s1 = input_all_flush_s1`) | FAIL | FAIL | FAIL | lemma h_pointer; at a1 also a_sum_exact, a_baseline_exact, a_full_exact |
| R8 | an admission in a gate's restart clock counts (`~window_restart_s1` to `~input_all_flush_s1` in the admission) | FAIL | FAIL | PASS | lemma h_pending_odd; at AVG_LOG2_MAX 1 as R6 |

The L, R and B faults were run on the RTL and the harnesses as they are now.

Shut bound proof (shut_bound.reduced, .limit17, .small), all in the gate:

| id | fault (one line) | reduced | limit17 | small | failing assertions |
|---|---|---|---|---|---|
| B1 | the restart one count late (`int'(gate_shut_count_q) == SHUT_LIMIT`); at SHUT_LIMIT 32 the 5-bit counter never gets there: no restart | FAIL | FAIL | FAIL | a_restart_exact |
| B2 | a refusal inside a trigger's hold counted (`& ~gate_trig_hold_active` dropped) | FAIL | FAIL | FAIL | a_restart_exact |
| B3 | the hold not cleared at a restart (`else if (gate_window_restart_s1)` to `else if (1'b0)` in the hold counter) | FAIL | FAIL | FAIL | a_admit_after_restart (reduced, small), a_row_bound (limit17) |
| B4 | the trigger-hold counter loaded by self-gating too (`input_gate_slot_s1.trig` to `gate_guard_withdraw_s1`) | FAIL | FAIL | FAIL | a_restart_exact |
| B5 | an empty slot counted (`input_gate_slot_s1.valid &` dropped from the refusal) | FAIL | FAIL | FAIL | a_restart_exact |
| B6 | an admission does not end the row (`gate_guard_admit_s1 \|` dropped from the clear) | FAIL | FAIL | FAIL | a_restart_exact |
| B7 | a restart in a flush clock (`& ~input_all_flush_s1` dropped from the restart) | FAIL | FAIL | FAIL | a_restart_exact |
| B8 | a trigger does not end the row (`input_gate_slot_s1.trig \|` dropped from the clear) | FAIL | FAIL | FAIL | a_restart_exact |
| B9 | a flush does not clear the trigger-hold counter | FAIL | FAIL | FAIL | a_restart_exact |

abc pdr reports the first property it disproves, so a fault may break more than the one named.

Saturation proof (saturation.reduced, .default, .tiny, .wide_frac): every fault FAIL in all four.
The S faults were not run again on this version of the block; the restore unit and its harness are
the ones they were run on.

| id | fault (one line) | failing assertions |
|---|---|---|
| S1 | no rounding constant (`\| HALF` dropped) | a_sat_set |
| S2 | q below MIN clamps to MAX | a_out_no_wrap |
| S3 | out_sat without full | a_sat_set |
| S4 | never saturates (`restore_over_s2 = 1'b0`): the wrapped value | a_sat_set |

## Limits of these proofs

- The whole-block proofs run at the reduced, tiny and wide sets only (G up to 7, N up to 4); the window at rings of 2 to 16
  samples (8 in the reduced set) with its flop array. The default window (1,024 samples, macro
  tiles) and the macro model are covered by the window bench and the top bench, not by a proof.
- The restore is proven at the default widths too (saturation.default) and for every baseline word,
  also outside the window's range.
- The latency and restored_ok proofs say nothing about the data: out_data, baseline_value and the
  gate's decisions are checked by the benches against the model (test-baseline-top) and, at the
  pins, by the top checker's twins of running_sum and saturation.
- running_sum leans on lemmas that read the window's registers and the flop array by name; the
  proof assumes the block's rule for N (changed only after a restart or before the first admission
  since the reset or restart).
- shut_bound is on the gate alone, with one assumption for the window's side of a restart (full
  low from a restart until the next valid slot, trigger or flush). The whole-block bound of the
  specification (at most SHUT_LIMIT refused samples in a row, then admissions) follows from it,
  running_sum's restart and restored_ok's a_restart_no_stale_admission together; no proof states
  it at the top's pins, where the refusals follow the data (self-gating). The top cases shut_step
  and shut_drift check the recovery at the pins.
- shut_bound runs at SHUT_LIMIT 3, 17 and 32, not at the default 4,096 (the counter's width only).
- Not proven formally: the gate's self-gating test, the hold counter's load and count-down (only
  its clearing at a restart, through shut_bound), the settings' clamping values (only the
  pre_guard clamp and the config_error flag, through latency), the admission line's withdraw
  (only its timing, through latency). Their unit benches (test-baseline-gate,
  test-baseline-guard) and the unit checkers cover them.
