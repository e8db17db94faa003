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
SHUT_LIMIT 2 (S_W 6); "wide" is DATA_W 4, AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3,
SHUT_LIMIT 8. The tiny and wide limits are the smallest legal ones at the top (PRE_GUARD_MAX + 1),
so that a restart comes after few samples.

The shut-limit restart is reachable in every top task: the pdr proofs are unbounded, so each
covers the traces with restarts (a full window, then SHUT_LIMIT self-gating samples outside
trigger holds with no admission between); the cover tasks at the tiny set reach one within their
24 steps (latency.cover_tiny: c_out_after_shut_restart, step 8; restored_ok.cover_tiny:
c_restored_after_shut_restart, step 11). running_sum drives the window's restart input freely, so
a restart can come in any clock.

## Proofs in `make formal`

Times are wall-clock seconds, all tasks through `make formal-run-baseline/<proof>` two at a time
(`make -j2`) on 8 cores shared with other builds (load average about 4 to 5); the twenty-one
tasks of the main list took 58 s together, and running_sum.a4 took 223 s alone. "Faults" names
the planted faults (tables below) the task was run against.

| proof | unit, parameters | property | depth, engine | time | result | faults |
|---|---|---|---|---|---|---|
| latency.reduced | opah_baseline, reduced; pins only (a cover reads the restart by name) | a_out_valid_latency: out_valid in cycle c exactly when the harness's expected pipeline has a sample due in c: a sample taken on the pins of t (registered, in_valid, no flush) is due in t + G + 3, G the capture of t's own pins if t is a capture, else the last capture; a registered flush on the pins of f drops every sample due from f + 2 on (the samples of f - 1 - G .. f); rst_n low drops every sample in flight. So out_valid follows in_valid by exactly G + 3 when rst_n is high in t - 2 .. t + G + 3 and flush low in t .. t + G + 1, and never otherwise. Also a_out_trig_latency (out_trig is that sample's in_trig), a_flags_with_valid (out_trig, out_admitted, restored_ok only with out_valid), a_restored_with_baseline, a_outputs_quiet_in_reset (every output 0 while rst_n is low in any of c - 3 .. c), a_out_holds (out_data and out_sat unchanged while out_valid is low), a_config_error_sticky and a_sat_sticky (flag(c) = set(c) or (flag(c - 1) and not status_clear(c - 2)), set from the pins of c - 2 for a clamped capture, from out_valid and out_sat of c for saturation). A shut-limit restart drops nothing, so it changes none of these | abc pdr | 3 | PASS | L1-L11 |
| latency.tiny | opah_baseline, tiny | as above | abc pdr | 1 | PASS | L1-L11 |
| latency.wide | opah_baseline, DATA_W 4, AVG_LOG2_MAX 4, PRE_GUARD_MAX 7, HOLD_MAX 3, SHUT_LIMIT 8 (G 0 .. 7, a ring of 16) | as above | abc pdr | 3 | PASS | L1-L11 |
| latency.cover_tiny | as latency.tiny | reached: an output at G = PRE_GUARD_MAX; an output after a flush dropped a sample in flight; a reset with samples in flight; out_trig; sat_sticky; config_error; an output after a capture changed G; an output after a shut-limit restart with samples in flight (the gate's `gate_window_restart_s1` read by name) | cover 24, smtbmc yices | 3 | PASS | |
| restored_ok.reduced | opah_baseline, reduced; pins, and the gate's restart by name | the harness counts out_admitted (one per admission of the window) since the last reset, capture or shut-limit restart, restarting the count at edge t + 3 for a capture on the pins of t (the window restarts at t + 2 and the outputs show the window of the clock before) and at edge c + 2 for `u_dut.u_gate.gate_window_restart_s1` high in clock c (N unchanged), with its own N from the captured pins. When the restart comes is the shut_bound proof's; the pins alone cannot tell it, as it follows the gate's self-gating. a_restored_ok_filled: restored_ok never high unless that count is at least 2^N; a_restored_ok_exact: restored_ok is out_valid with the count at 2^N or more; a_baseline_valid_exact: baseline_valid is the count at 2^N or more; a_restart_no_stale_admission: out_admitted low in cycles c + 1 .. c + G + 2 after a restart in clock c (the decision slot of c, the line's G entries and the restart's own slot: no sample decided before the restart reaches the window after it; G the harness's own capture; a capture ends the check) | abc pdr | 9 | PASS | L1-L11, B3 |
| restored_ok.tiny | opah_baseline, tiny | as above | abc pdr | 2 | PASS | L1-L11, B3 |
| restored_ok.wide | as latency.wide | as above | abc pdr | 12 | PASS | L1-L11 |
| restored_ok.cover_tiny | as restored_ok.tiny | reached: restored_ok at the first possible count with N >= 1; restored_ok after a flush restarted a full window; baseline_valid at N = AVG_LOG2_MAX; restored_ok after a shut-limit restart of a full window | cover 24, smtbmc yices | 3 | PASS | |
| shut_bound.reduced | opah_baseline_gate, DATA_W 8, AVG_LOG2_MAX 3, HOLD_MAX 15, SHUT_LIMIT 32 (the reduced set); ports only | the harness keeps its own trigger-hold count (loaded with the slot's H at every trigger, counting down otherwise, 0 at reset and flush) and its own self-gating test, abs(x 2^A - b) > T 2^A with full, in 64-bit arithmetic from the gate's inputs (not the gate's withdraw). It counts the self-gating slots with no trigger, no flush and outside its trigger-hold count; an admission (a valid slot with the gate's admit), a flush, a reset or the gate's restart clears the count; a trigger, a slot inside a trigger's hold, an empty slot and a held sample within T leave it. a_count_bound: the count with the slot of the clock never exceeds SHUT_LIMIT; a_restart_exact: gate_window_restart_s1 exactly when the slot is counted and the count before it is SHUT_LIMIT - 1 (so never in a flush clock, never with a trigger, never inside a trigger's hold, never for a sample within T); a_admit_after_restart: from a restart until a valid slot, a trigger or a flush, a valid slot without a trigger and no flush is admitted (the hold is cleared). Inputs free: the slot (valid, trig, data), flush, T and H in every clock (H at most HOLD_MAX, as the settings clamp it; the properties hold with H changing anywhere, so the proof does not need it stable between flushes), full and the baseline; one assumption, the window's side of a restart: full is low from a restart until the next valid slot, trigger or flush (the window is empty after the restart, running_sum's a_full_exact with the restart input, and no sample decided before it is admitted after it, restored_ok's a_restart_no_stale_admission) | abc pdr | 12 | PASS | B1-B14, L11 |
| shut_bound.limit5 | as above, SHUT_LIMIT 5 (below HOLD_MAX, as the gate takes any limit from 2; not a power of two, so the 3-bit counter does not wrap to 0 by itself at the restart) | as above | abc pdr | 2 | PASS | B1-B14, L11 |
| shut_bound.small | as above, DATA_W 4, AVG_LOG2_MAX 1, HOLD_MAX 1, SHUT_LIMIT 2 (the gate's lowest limit) | as above | abc pdr | 1 | PASS | B1-B14, L11 |
| shut_bound.cover_reduced | as shut_bound.reduced | reached, each a restart whose count spans: an empty slot (step 33); a held sample within T (step 33); a trigger with H = HOLD_MAX that paused a nonzero count, with a self-gating sample in the last clock of its hold, not counted (step 48); two triggers with H >= 1, each pausing a nonzero count, the second after the first one's hold (a trigger train, step 36). Also a flush in the clock of the SHUT_LIMIT-th counted sample (no restart, step 32) and an admission after a restart (step 33) | cover 56, smtbmc yices | 14 | PASS | |
| shut_bound.cover_limit5 | as shut_bound.limit5 | as above (the trigger's hold of 15 at step 21, the train at step 9) | cover 28, smtbmc yices | 2 | PASS | |
| shut_bound.cover_small | as shut_bound.small | as above (the train at step 6) | cover 12, smtbmc yices | 2 | PASS | |
| running_sum.reduced | opah_baseline_window, DATA_W 8, AVG_LOG2_MAX 3 (the reduced set); reads the window's registers and the flop array by name (lemmas) | the harness keeps the last 2^A admitted samples (an admission: admit with no restart in the clock) and their count K since the restart or reset; input_all_flush_s1 and gate_window_restart_s1 are free and either restarts the harness's window. a_sum_exact: S equals the plain sum of the last min(K, 2^N) of them in every clock; a_baseline_exact: b = that sum times 2^(A-N); a_full_exact: full = K >= 2^N; a_read_not_written: the RAM never reads the address written in the same clock. Inputs free but for the block's rules: N in 0 .. A, changed only in the clock after a restart or while nothing was admitted since the reset or restart (the reset capture). Lemmas: the window's pointer is the harness's; history 1 and 2 the last two admitted samples; the combining register the last sample after an even admission; every complete word of the ring holds its two samples; for N >= 2 the RAM's read data (the clock after a read), the read register and the odd register hold the leaving samples of the next admissions | 5, smtbmc bitwuzla | 29 | PASS | R1-R8 |
| running_sum.a2 | as above, DATA_W 4, AVG_LOG2_MAX 2 (N = 2 the largest: the first read at the fill's start) | as above | 5, smtbmc bitwuzla | 3 | PASS | R1-R8 |
| running_sum.a1 | as above, DATA_W 4, AVG_LOG2_MAX 1 (one RAM word; the history registers alone) | as above | 5, smtbmc bitwuzla | 2 | PASS | R1-R8 |
| saturation.reduced | opah_baseline_restore, DATA_W 8, AVG_LOG2_MAX 3; pins of the unit only | for every x, every S_W-bit baseline word b and full flag of the decision slot: a_out_no_wrap: out_data is, with full, min(max(q, MIN), MAX), q = floor((x 2^A + 2^(A-1) - b) / 2^A) in the harness's 64-bit arithmetic, and x without full; loaded only with out_valid (a valid slot, no flush), held otherwise; a_out_sat_exact: out_sat exactly when full and q was clamped; a_out_valid, a_out_trig, a_out_admitted, a_restored_ok, a_baseline_valid, a_baseline_value: the specification's output table; a_sat_set: the sticky's set is a loaded saturated sample; a_restore_reset: every output 0 in reset | 3, smtbmc bitwuzla | 1 | PASS | S1-S4 |
| saturation.default | as above, DATA_W 16, AVG_LOG2_MAX 10 (the default set) | as above | 3, smtbmc bitwuzla | 1 | PASS | S1-S4 |
| saturation.tiny | as above, DATA_W 4, AVG_LOG2_MAX 1 (the rounding constant 2^0) | as above | 3, smtbmc bitwuzla | 1 | PASS | S1-S4 |
| saturation.wide_frac | as above, DATA_W 4, AVG_LOG2_MAX 12 (the most fraction bits) | as above | 3, smtbmc bitwuzla | 1 | PASS | S1-S4 |

## Slow proof (`make formal-slow`)

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| running_sum.a4 | opah_baseline_window, DATA_W 8, AVG_LOG2_MAX 4 (16 samples, 8 words of 16 bits), lemmas | as running_sum.reduced | 2, smtbmc bitwuzla | 223 | PASS |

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
| shut_bound: a_count_bound, a_restart_exact, a_admit_after_restart | the gate checker's (opah_baseline_gate_checker.sv) a_shut_bound, a_restart_at_limit with a_no_restart_in_flush, a_admit_after_restart | the same count from the unit's ports with its own trigger-hold count and its own exact self-gating test; the checker clears its count at its own expected admission, the proof at the gate's admit output; the checker runs in the gate bench with the bench's window, so it needs no assumption on full (it asserts the bound and the admission after a restart only while the window is empty from a restart to the next valid slot); it also checks the shut counter by name (a_shut_count_table). Read, not run here |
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

All faults in these tables were run with these harnesses on copies of this rtl/.

Top proofs (latency.reduced, .tiny, .wide; restored_ok.reduced, .tiny, .wide; the same result at
all three sizes):

| id | fault (one line) | latency | restored_ok | failing assertions |
|---|---|---|---|---|
| L1 | guard: the tap one entry early (`== G_W'(entry)` for `entry + 1`) | FAIL | FAIL | a_out_valid_latency, a_out_trig_latency; a_restart_no_stale_admission (the first admission after a restart comes out a clock early, inside the harness's G + 2 cycles) |
| L2 | input stage: a flush keeps the sample of its own clock (`in_valid & ~flush` to `in_valid`) | PASS | PASS | equivalent: the guard empties the line and s2 in the flush's s1 clock, so the sample never reaches the output or the window |
| L3 | guard: a flush keeps the decision slot (`guard_s2_valid_q <= guard_tap_valid` in the flush branch) | FAIL | PASS | a_out_valid_latency; the restore drops that slot's admission, so the count is unchanged |
| L4 | restore: restored_ok without full | FAIL | FAIL | a_restored_with_baseline; a_restored_ok_exact, a_restored_ok_filled |
| L5 | window: full one admission early (`window_fill_last - A'(1)`) | PASS | FAIL | a_baseline_valid_exact; latency does not look at full |
| L6 | sticky: the clear wins over a set (`(flags \| set) & ~clear`) | FAIL | PASS | a_config_error_sticky; restored_ok does not look at the flags |
| L7 | settings: pre_guard clamped to PRE_GUARD_MAX - 1 | FAIL | FAIL | a_out_valid_latency and a_out_trig_latency (reduced), a_out_trig_latency (tiny), a_out_valid_latency (wide); a_restart_no_stale_admission (as L1) |
| L8 | restore: out_trig not gated by the slot's valid and flush | FAIL | PASS | a_flags_with_valid, a_out_trig_latency; restored_ok does not look at out_trig |
| L9 | settings: no capture after reset (`settings_init_s1 \|` dropped) | FAIL | FAIL | a_config_error_sticky (reduced, tiny), a_out_valid_latency and a_out_trig_latency (wide); a_baseline_valid_exact |
| L10 | top: the window never sees the gate's restart (`.gate_window_restart_s1(1'b0)` on the window) | PASS | FAIL | a_baseline_valid_exact, a_restored_ok_exact, a_restored_ok_filled; latency: the restart drops nothing, with or without it |
| L11 | gate: a restart at the limit whatever the slot's verdict (`gate_shut_counted_s1` to `input_gate_slot_s1.valid` in the restart), so an admitted or held sample restarts | PASS | FAIL | a_restart_no_stale_admission (the restart's own admitted slot reaches the window after it); shut_bound.reduced, .limit5 and .small: a_restart_exact |

Window proof (running_sum.reduced, .a2, .a1):

| id | fault (one line) | reduced | a2 | a1 | failing assertions |
|---|---|---|---|---|---|
| R1 | an even leaving sample from the read register's odd half | UNKNOWN | UNKNOWN | PASS | a_sum_exact, a_baseline_exact in the induction step (the base case of 5 steps does not reach a full window of N >= 2 that reads); AVG_LOG2_MAX 1 never takes x' from the RAM |
| R2 | the odd register loads at every even admission, full or not | PASS | PASS | PASS | equivalent: before the window is full x' is 0 and the odd register is loaded again at the next even admission of a full window before it is used |
| R3 | a restart keeps S | FAIL | FAIL | FAIL | a_sum_exact |
| R4 | the first read one admission late (`window_read_start = window_fill_last`) | FAIL | FAIL | PASS | lemma h_read_word_odd; a1 never reads |
| R5 | history 2 takes the new sample instead of history 1 | FAIL | FAIL | FAIL | lemma h_hist2 |
| R6 | an admission in a restart clock counts (`& ~window_restart_s1` dropped) | FAIL | FAIL | PASS | lemma h_pending_odd; at AVG_LOG2_MAX 1 the registers it touches are rewritten before they are used |
| R7 | the gate's restart ignored (`window_restart_s1 = input_all_flush_s1`) | FAIL | FAIL | FAIL | lemma h_pointer |
| R8 | an admission in a gate's restart clock counts (`~window_restart_s1` to `~input_all_flush_s1` in the admission) | FAIL | FAIL | PASS | lemma h_pending_odd; at AVG_LOG2_MAX 1 as R6 |

Shut bound proof (shut_bound.reduced, .limit5, .small), all in the gate; B3 also on
restored_ok.reduced and .tiny:

| id | fault (one line) | reduced | limit5 | small | failing assertions |
|---|---|---|---|---|---|
| B1 | the restart one count late (`int'(gate_shut_count_q) == SHUT_LIMIT`): at SHUT_LIMIT 32 and 2 the counter never gets there (no restart), at 5 the restart comes at the sixth | FAIL | FAIL | FAIL | a_restart_exact |
| B2 | a self-gating sample inside a trigger's hold counted (`& ~gate_trig_hold_active` dropped) | FAIL | FAIL | FAIL | a_restart_exact |
| B3 | the hold not cleared at a restart (`else if (gate_window_restart_s1)` to `else if (1'b0)` in the hold counter) | FAIL | FAIL | FAIL | a_admit_after_restart; restored_ok.reduced and .tiny PASS: the held samples after the restart are not admitted, which delays the fill and breaks no count |
| B4 | the trigger-hold counter loaded by self-gating too (`input_gate_slot_s1.trig` to `gate_guard_withdraw_s1`) | FAIL | FAIL | FAIL | a_restart_exact |
| B5 | an empty slot counted (`gate_self_s1` to `window_gate_full & gate_exceed_s1` in the count) | FAIL | FAIL | FAIL | a_restart_exact |
| B6 | an admission does not clear the count (`gate_guard_admit_s1 \|` dropped from the clear) | FAIL | FAIL | FAIL | a_restart_exact |
| B7 | a restart in a flush clock (`& ~input_all_flush_s1` dropped from the restart) | FAIL | FAIL | FAIL | a_restart_exact |
| B8 | a trigger clears the count (`input_gate_slot_s1.trig \|` added to the clear) | FAIL | FAIL | FAIL | a_restart_exact |
| B9 | a flush does not clear the trigger-hold counter | FAIL | FAIL | FAIL | a_count_bound (reduced), a_restart_exact (limit5, small) |
| B10 | every refused sample counted, held ones within T too (`gate_self_s1` to `input_gate_slot_s1.valid & ~gate_guard_admit_s1` in the count) | FAIL | FAIL | FAIL | a_restart_exact |
| B11 | a flush does not clear the shut counter | FAIL | FAIL | FAIL | a_restart_exact |
| B12 | self-gating at abs(x 2^A - b) = T 2^A above b (`>` to `>=` in the gate's comparison) | FAIL | FAIL | FAIL | a_restart_exact (the harness's own comparison counts differently) |
| B13 | a trigger's own self-gating sample counted (`& ~input_gate_slot_s1.trig` dropped from the count) | FAIL | FAIL | FAIL | a_restart_exact |
| B14 | the restart does not clear the count (`\| gate_window_restart_s1` dropped from the clear) | PASS | FAIL | PASS | a_restart_exact (limit5); equivalent at SHUT_LIMIT 32 and 2, powers of two, where the counter at SHUT_LIMIT - 1 wraps to 0 at the restart whether cleared or not |

abc pdr and smtbmc report the first property they disprove, so a fault may break more than the one
named.

Saturation proof (saturation.reduced, .default, .tiny, .wide_frac): every fault FAIL in all four.

| id | fault (one line) | failing assertions |
|---|---|---|
| S1 | no rounding constant (`\| HALF` dropped) | a_sat_set |
| S2 | q below MIN clamps to MAX | a_out_no_wrap |
| S3 | out_sat without full | a_sat_set |
| S4 | never saturates (`restore_over_s2 = 1'b0`): the wrapped value | a_sat_set |

## Limits of these proofs

- The whole-block proofs run at the reduced, tiny and wide sets only (G up to 7, N up to 4); the
  window at rings of 2 to 16 samples (8 in the reduced set) with its flop array. The default
  window (1,024 samples, macro tiles) and the macro model are covered by the window bench and the
  top bench, not by a proof.
- The restore is proven at the default widths too (saturation.default) and for every baseline word,
  also outside the window's range.
- The latency and restored_ok proofs say nothing about the data: out_data, baseline_value and the
  gate's decisions are checked by the benches against the model (test-baseline-top) and, at the
  pins, by the top checker's twins of running_sum and saturation.
- running_sum leans on lemmas that read the window's registers and the flop array by name; the
  proof assumes the block's rule for N (changed only after a restart or before the first admission
  since the reset or restart).
- shut_bound is on the gate alone, with one assumption for the window's side of a restart (full
  low from a restart until the next valid slot, trigger or flush), and its count clears at the
  gate's admit output (whether a slot should be admitted is the gate bench's). The whole-block
  bound of the specification (between two admissions at most SHUT_LIMIT samples self-gate outside
  a trigger's hold) follows from it with running_sum's restart (the window is not full again
  before 2^N admissions, so no sample self-gates between a restart and the next admission) and
  restored_ok's a_restart_no_stale_admission; no proof states it at the top's pins, where the
  self-gating follows the data. The top cases shut_step, shut_drift and shut_triggers check the
  recovery at the pins.
- shut_bound runs at SHUT_LIMIT 2, 5 and 32, not at the default 4,096 (the counter's width only).
- Not proven formally: the gate's withdraw and admit of a self-gating sample (shut_bound's own
  comparison decides only which samples count, so a wrong comparison in the gate shows as a wrong
  restart, fault B12), the hold counter's load and count-down (only its clearing at a restart,
  through shut_bound), the settings' clamping values (only the pre_guard clamp and the
  config_error flag, through latency), the admission line's withdraw (only its timing, through
  latency). Their unit benches (test-baseline-gate, test-baseline-guard) and the unit checkers
  cover them.
