# Formal proofs

SymbiYosys proofs of the block's key properties, written from doc/shaper.rst. `make formal` runs every
proof in the list below, in parallel (`FORMAL_JOBS`, default `nproc`), prints one line per proof and
`N passed, N failed`, and fails unless every proof ends PASS: a failed, undecided (UNKNOWN),
timed-out or errored proof is a failure. `make formal-slow` runs the proofs that take minutes each
(last table). Each proof builds into `build/formal/<proof>/` (log in `build/formal/<proof>.log`).

Every proof is complete: k-induction (smtbmc, `mode prove`) with the depth given, or abc pdr
(property-directed reachability, `mode prove`, complete without a depth), never a bounded check alone.
A cover task (`mode cover`, smtbmc) passes only when every cover statement of its harness is reached
within its depth; it shows that the cases a proof speaks of occur. The design is read with
`read_slang` from `rtl/opah_shaper.f` plus the harness; the harness instantiates the unit, keeps its own history registers and asserts one expression per clock
(immediate assertions). Its first proof step is forced into reset; the design's own flops start
unconstrained, so the base case shows that reset clears them. Asynchronous resets are modelled by
`async2sync` (the reset takes effect in the cycle it is low).

Reduced widths: "reduced" below means DATA_W 4, COEF_W 6, COEF_FRAC 3, GUARD_W 1 (SAMPLE_W 5,
ACC_W 13). Where the proof reads internal names, they are the fixed ones (`active_coef_q`,
`state_*_q`, `loader_input_swap_s0`, `loader_section_shadow`, `cascade_slot`) and, where noted, the
Booth instances' ports and the section's adder outputs (`pre_term_s0`, `close_acc_s0`), the loader's
`bit_count_q` and `frame_bad_q` (loader_commit.default1, .default3) and the discriminator's `armed_q`
(disc_arming.default, .small).

## Proofs in `make formal`

Run times are wall-clock seconds of the last run, at the default GUARD_W 17 (2026-12-19): `make formal`
with this list, two proofs at a time (`FORMAL_JOBS=2`), on 8 cores shared with other builds and a
layout run (load average about 5); the whole list took 53 s. An earlier run at GUARD_W 12, all proofs
in parallel on a busier machine, took 3 min 48 s, the saturation.clamp tasks about 180 s each.

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| latency.sections3 | opah_shaper, reduced, SECTIONS 3 | out_valid is adc_valid LATENCY clocks earlier, except samples taken in reset or its release (rst_n high in c-2, c-1 and c for a capture in cycle c) and samples in flight at a flush edge; out_ovr is the ovr of that same sample (none lost, added or moved); out_data, out_ovr, out_sat hold when out_valid is low | 10, smtbmc yices | 3 | PASS |
| latency.sections1 | as above, SECTIONS 1 | as above | 10, smtbmc yices | 2 | PASS |
| swap_biquad.section0 | opah_biquad, reduced, INPUT_FRAC_W 0 | active set changes only at a marker edge and then equals the shadow slice; reset set is passthrough; closing multiplies take the active b0, a1 (also in a marker cycle); the pre-term multiplies take the shadow b1, b2, a2 in a marker cycle and the active ones otherwise, on (x, x1, y1) for a valid slot and (x1, x2, y2) for an empty marker slot; epoch: the b1, b2, a2 that formed state_pre_term_q are always the active set's (or P is 0 after reset or flush); state shifts on a valid sample, holds on an empty slot (P reloads only with a marker), clears on flush; outgoing valid, swap and data (y1) | 3, smtbmc yices | 1 | PASS |
| swap_biquad.later | as above, INPUT_FRAC_W 1 (internal-format input) | as above | 3, smtbmc yices | 1 | PASS |
| swap_shaper.sections3 | opah_shaper, reduced, SECTIONS 3 | a commit accepted in cycle c: section k holds, while sample t is in its incoming slot (cycle t+1+k), the set in effect on the pins in cycle t (new sets from the shadow as it stands in cycle c+1, so a bit loaded with the commit counts); the marker is in section k's slot k+1 cycles after the commit; coef_busy is high exactly in c+1 .. c+SECTIONS; an accepted commit needs coef_commit and not busy; the shadow sets do not change while busy | 10, smtbmc yices | 2 | PASS |
| swap_shaper.sections1 | as above, SECTIONS 1 | as above | 10, smtbmc yices | 1 | PASS |
| saturation.clamp_section0 | opah_biquad, default widths (16, 27, 24, 17), INPUT_FRAC_W 0 | the sample registered in y1 and the outgoing slot is round half up of the section's accumulator, then clamped: inside [Y_MIN, Y_MAX] the rounded value, above it exactly Y_MAX, below it exactly Y_MIN (the range end on the side of the sum's sign, never a wrapped value); the slot's sat is the incoming sat or the clamp and ovr travels with the sample; the status pulse is a valid, unflushed, clamped sample | 2, smtbmc bitwuzla | 5 | PASS |
| saturation.clamp_later | as above, INPUT_FRAC_W 17 | as above | 2, smtbmc bitwuzla | 5 | PASS |
| saturation.range_section0 | opah_biquad, reduced, INPUT_FRAC_W 0 | as clamp, and the pre-term register stays within three products' range, +-3 x 2^(COEF_W+SAMPLE_W-2), so the closing sum cannot wrap ACC_W | 2, smtbmc bitwuzla | 1 | PASS |
| saturation.range_later | as above, INPUT_FRAC_W 1 | as above | 2, smtbmc bitwuzla | 1 | PASS |
| trigger_disc | opah_trigger_disc, DATA_W 16 | trig_pulse never high two clocks running, never while rst_n is low or in the clock after, only for a valid unflushed sample at the same edge | 4, smtbmc yices | 1 | PASS |
| trigger_shaper | opah_shaper, reduced, SECTIONS 3 | trig_pulse never two clocks running and only with out_valid; every output pin is 0 until rst_n has been high four cycles (reset, the synchronizer's two edges, the first capture) | 10, smtbmc yices | 2 | PASS |
| loader_commit.sections1 | opah_coef_loader, SECTIONS 1, COEF_W 6, COEF_FRAC 3: FRAME_BITS 30, the counter (5 bits) stops at 31; only the ports are read | the harness counts from the pins the loads taken (coef_load while not busy) since the previous commit seen while not busy (or reset), stopping at FRAME_BITS + 1, and whether a load or commit was refused (while busy) since then. The accepted commit (loader_input_swap_s0) is exactly: coef_commit, not busy, FRAME_BITS loads taken counting one in the commit's clock, nothing refused; coef_busy is exactly "a commit accepted in one of the last SECTIONS clocks" (0 in reset); coef_error is 0 in reset, is raised by every other commit seen and every refused load or commit in the clock before, and is otherwise the previous coef_error less a status_clear (so an event wins over a clear, and nothing else raises it); the shadow sets, laid out as the specification's frame, are the reset set in reset and the clock after, hold unless a load was taken (so also while busy), and on a taken load shift coef_data in at the bottom; coef_sdo is the frame's top bit | abc pdr | 1 | PASS |
| loader_commit.sections3 | as above, SECTIONS 3: FRAME_BITS 90, the counter (7 bits) stops at 91 | as above | abc pdr | 14 | PASS |
| loader_commit.default1 | as above, SECTIONS 1, default COEF_W 27, COEF_FRAC 24: FRAME_BITS 135, the counter (8 bits) stops at 136 | as above, and two lemmas read by name: the unit's bit_count_q is the harness's load count, its frame_bad_q the harness's refusal flag | 4, smtbmc yices | 0 | PASS |
| loader_commit.default3 | as default1, SECTIONS 3: FRAME_BITS 405, the counter (9 bits) stops at 406 | as default1 | 6, smtbmc yices | 2 | PASS |
| loader_commit.cover_sections1, .cover_sections3 | as sections1, sections3 | reached: an accepted commit, one whose frame's last load comes in its clock, a commit after more than FRAME_BITS loads (the count stopped), a refused load, a status_clear in the clock of an error event | cover 36 and 96, smtbmc yices | 1, 7 | PASS, PASS |
| disc_arming.default | opah_trigger_disc, DATA_W 16; reads the unit's armed_q by name | the harness registers the settings every clock (reset value 0), forms the level (the sample, or with negative polarity its negation saturated to 2^(DATA_W-1) - 1) and threshold - hysteresis DATA_W + 4 bits wide, and keeps its own armed flag. trig_pulse is exactly "armed, and a valid unflushed sample's level >= threshold" of the clock before (0 in reset); armed_q equals the harness's flag; disarmed in reset and the clock after, after a pulse and after a flush; from disarmed it arms exactly on a valid unflushed sample below threshold - hysteresis; once armed it stays armed until a pulse or a flush | 8, smtbmc yices | 2 | PASS |
| disc_arming.small | as above, DATA_W 4 | as above | 8, smtbmc yices | 1 | PASS |
| disc_arming.ports | as above, DATA_W 16, nothing read by name | trig_pulse alone against the harness's own armed flag | abc pdr | 1 | PASS |
| disc_arming.cover | as above, DATA_W 4 | reached: a pulse, a re-arm, a re-arm level below the sample range, a negative-polarity pulse on the most negative sample | cover 12, smtbmc yices | 0 | PASS |
| arith.contract_4x4, _4x6, _5x6 | opah_booth_pp + opah_csa_tree + `+`, MCAND x MPLIER 4x4 (PROD_W 10, for mac_4x4), 4x6 (12) and 5x6 (13): the widths of the reduced biquad's multiplies | rows plus the sign constant, summed by `+` and by the tree and one adder, equal +-mcand*mplier (free negate) mod 2^PROD_W; the product is within +-2^(MCAND_W+MPLIER_W-2) | 1, smtbmc bitwuzla | 1, 1, 1 | PASS, PASS, PASS |
| arith.contract_6x6, _7x7 | as above, PROD_W = MCAND_W + MPLIER_W + 2 | as above | 1, smtbmc bitwuzla | 2, 5 | PASS, PASS |
| arith.mac_4x4 | two Booth multiplies 4x4, PROD_W 10 | with the Booth contract assumed for both multiplies (proven at 4x4 by arith.contract_4x4), their rows, a free addend and the merged constant in one tree and one `+` equal the multiply-add; the tree alone keeps the sum of free rows at 1, 2 and 5 rows | 1, smtbmc bitwuzla | 19 | PASS |


## Slow proofs (`make formal-slow`)

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| saturation.range_default_section0 | opah_biquad, default widths, INPUT_FRAC_W 0 | as saturation.range | 2, smtbmc bitwuzla | 22 | PASS |
| saturation.range_default_later | as above, INPUT_FRAC_W 17 | as above | 2, smtbmc bitwuzla | 39 | PASS |
| saturation.exact_section0 | opah_biquad, DATA_W 4, COEF_W 4, COEF_FRAC 2, GUARD_W 1, INPUT_FRAC_W 0 | as saturation.range, with the sum computed in the harness as b0 x + P - a1 y1 with exact `*` products of the active set and the registered P | 2, smtbmc bitwuzla | 272 | PASS |
| saturation.exact_later | as above, INPUT_FRAC_W 1 | as above | 2, smtbmc bitwuzla | 358 | PASS |
| arith.contract_8x8 | as arith.contract_6x6, 8x8 | as above | 1, smtbmc bitwuzla | 252 | PASS |

The two saturation.range_default tasks were run again at GUARD_W 17 after `make formal`, two at a time
(`make formal-slow` with these two, 39 s together); the other three rows are from the earlier run at
GUARD_W 12 (alone after `make formal`, 8 cores shared with other builds, 6 min): their parameters are
fixed in the sby files, and they were not run again.

Not in either list: the multiply-add at 4x6 (`mac_4x6`, 14 rows of 12 bits in one tree) timed out at
400 s and was removed; 10x9 and the default widths were not attempted for the multiply-add.

## Limits of these proofs

- SAT/SMT solvers prove multiplier and carry-save-tree equivalence only at small widths here: one
  Booth multiply through its tree against `*` took about 1 s at 6x6, 13 s at 7x7 and 140 s at 8x8
  (bitwuzla, alone on the machine); a carry-save tree of 8 free rows against a plain sum did not
  finish in 100 s at 11 bits, and the two-product multiply-add finished only at 4x4 (8 rows). So the
  arithmetic is proven at the widths in the tables, not at 10x9 or the default 33x27; the arith unit
  bench checks the default widths by simulation.
- The biquad proofs split the section: the routing of coefficients and operands and the state rules
  (swap_biquad, reduced widths), the round-and-clamp of the section's own accumulator
  (saturation.clamp, default widths) and the pre-term range (saturation.range); the accumulator
  against exact `*` products only at COEF_W 4 (saturation.exact, slow).
  That every output sample is the direct-form-I sum of one set follows from these rules by induction
  over the samples; the solver does not check that composition in one proof.
- The swap_biquad and swap_shaper proofs read the Booth instances' ports and the loader's accepted
  commit by name; a renamed instance makes them fail at elaboration, never pass.
- The loader's commit check is proven on the unit (loader_commit); swap_shaper, on the whole cascade,
  still takes the loader's accepted commit as given. abc pdr at the default COEF_W 27 (FRAME_BITS 405)
  was stopped after 4 minutes at its 90th frame, so the default widths are proven by k-induction with
  two lemmas that read bit_count_q and frame_bad_q by name (a renamed flop fails at elaboration); at
  COEF_W 6 abc pdr proves the same properties from the ports alone.
- A fault whose first effect needs a full frame (135 or 405 loads) leaves loader_commit.default1 and
  .default3 UNKNOWN, not FAIL: the induction step fails, and the base case (depth 4 or 6) cannot reach a
  frame. `make formal` counts UNKNOWN as a failure; the COEF_W 6 tasks give the counterexample.
- disc_arming.default and .small read opah_trigger_disc's armed_q by name, armed as 1;
  disc_arming.ports checks trig_pulse alone.
- Reset is one value per step: with `async2sync`, rst_n low in a step clears the flops in that step
  and holds them at the edge that ends it. A reset pulse that starts and ends between two clock
  edges, which the specification allows (at least 5 ns low), has no trace here: rst_n
  cannot be low inside a step and high at its edge. The harnesses' own views of reset (`rst_n_d1_q`,
  `rst_n_d2_q`, `rst_n_hist_q`, `edge_ran`, `capture_ok`, `released`) read rst_n once a step, as the
  bound checkers once read it at the clock edges; within this model they are right, and no harness
  assertion was changed for the pulse. Fed such a pulse they would expect the captures it drops. The
  block's state after a pulse inside cycle k is the state a reset in step k-1 leaves in this model
  at step k (everything edge k captured is cleared), so what follows a pulse is covered from there on;
  the pulse itself, with the checkers that now follow rst_n at once, is run by the top-level bench
  (`test-top`, case reset_pulse). A multiclock model (`clk2fflogic`) could express it; not attempted.

## Concurrent SVA twins (run by the Verilator benches)

| property | checker |
|---|---|
| fixed latency | tests/shaper/checkers/opah_shaper_checker.sv (out_valid against the valid history) |
| set never changes mid-sample, cascade | tests/shaper/checkers/opah_shaper_checker.sv (marker, busy window, per-section swap edge), tests/shaper/checkers/opah_coef_loader_checker.sv (busy window, shadow stable while busy) |
| set never changes mid-sample, section | tests/shaper/checkers/opah_biquad_checker.sv (active set changes only at a marker, pre-term epoch) |
| saturation never wraps | tests/shaper/checkers/opah_biquad_checker.sv (output range, clamp direction, closing sum against `*`) |
| trigger one clock, silent in reset | tests/shaper/checkers/opah_trigger_disc_checker.sv, tests/shaper/checkers/opah_shaper_checker.sv |
| loader commit check, coef_error, coef_busy, shadow chain (loader_commit) | tests/shaper/checkers/opah_coef_loader_checker.sv: a_accept_exact, a_busy_after_accept, a_error_raised, a_error_next, a_shadow_holds, a_shadow_frozen_busy, a_shadow_shift, a_sdo_far_end, a_loader_reset, on the checker's own count of loads and refusals from the pins (the lemmas' counterparts, a_swap_only_when_accepted and a_refusal_marks_bad, were already there) |
| discriminator firing and arming (disc_arming) | tests/shaper/checkers/opah_trigger_disc_checker.sv: a_pulse_exact, a_armed_exact, a_rearm_exact, a_armed_holds, a_disarmed_after_release, on the checker's own settings registers, level and armed flag; with the existing a_pulse_disarms, a_flush_disarms, a_silent_in_reset |
| arithmetic | no SVA checker; tests/shaper/unit/arith (bench against `*`) and the closing-sum property in opah_biquad_checker.sv |

The latency proof's out_ovr tag and the trigger_shaper rule that every output pin is 0 in reset and
in the cycle after release are twinned by `a_output_tag` and `a_outputs_quiet_in_reset` in
tests/shaper/checkers/opah_shaper_checker.sv; both fired on a planted fault in a copy of the output stage.
The arithmetic has no SVA twin: the arith bench checks it by simulation instead.

## Planted faults: loader_commit and disc_arming

Each fault is one line changed in a copy of rtl/ (never in rtl/; the copies are not kept). The proof
tasks were run with the sby file's `rtl` entry pointing at the copy, and the unit bench with
`RTL_DIR=<copy>` and `BENCH_EXTRA_RUNFLAGS="+checkers_only +verilator+error+limit+1000"`, so that only
the bound checkers decide. FAIL: a counterexample; UNKNOWN: the induction step fails and the base case
is too short to reach the fault (never a pass). Assertions named are those the tools reported failing,
over all tasks of the row.

| fault (one line) | sections1 | sections3 | default1 | default3 | failing proof assertions | SVA that fired (test-loader, checkers only) |
|---|---|---|---|---|---|---|
| accepted commit ignores the bad mark (`& ~frame_bad_q` dropped) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_accept_exact, a_busy_exact | a_accept_exact, a_busy_after_accept, a_error_next, a_error_raised, a_shadow_shift (and the older a_swap_only_when_accepted, a_no_swap_on_refusal) |
| counter wraps (the `!= COUNT_OVER` stop dropped) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_accept_exact, a_busy_exact, a_error_next, a_error_raised; l_count | a_accept_exact, a_busy_after_accept, a_error_next, a_error_raised, a_shadow_shift (and a_count_saturates) |
| load in the commit's clock not counted (accept compares bit_count_q) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_accept_exact, a_busy_exact, a_error_next | a_accept_exact, a_busy_after_accept, a_error_next, a_error_raised, a_shadow_holds, a_shadow_frozen_busy, a_shadow_shift (and a_swap_only_when_accepted and others) |
| refused request raises no error (`\| host_request_refused` dropped from the error set) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_error_raised, a_error_next | a_error_raised, a_error_next (and a_error_on_rejection) |
| status_clear wins over an error event (in the copy's opah_sticky: `(flags \| set) & ~clear`) | FAIL | FAIL | FAIL | FAIL | a_error_raised, a_error_next | a_error_raised, a_error_next (and a_error_on_rejection) |
| busy one clock short (busy countdown shifts by 2) | PASS (equal logic at SECTIONS 1) | FAIL | PASS (as sections1) | UNKNOWN | a_error_raised, a_error_next; a_busy_exact | a_busy_after_accept, a_error_next, a_error_raised, a_shadow_holds, a_shadow_frozen_busy (and a_busy_exact, a_busy_run); the bench's default set is SECTIONS 3 |
| shadow chain shifts while busy (enable `coef_load`) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_chain_holds, a_chain_frozen_busy | a_shadow_holds, a_shadow_frozen_busy (and a_chain_holds, a_chain_frozen_while_busy) |
| a refusal does not mark the frame bad (`frame_bad_q <= 1'b0`) | FAIL | FAIL | UNKNOWN | UNKNOWN | a_accept_exact; l_bad | a_accept_exact, a_busy_after_accept, a_error_next, a_error_raised, a_shadow_shift (and a_refusal_marks_bad) |

| fault (one line) | default | small | ports | failing proof assertions | SVA that fired (test-disc, checkers only) |
|---|---|---|---|---|---|
| fires on level > threshold | FAIL | FAIL | FAIL | a_pulse_exact, a_armed_exact | a_pulse_exact, a_armed_exact |
| re-arms on level <= threshold - hysteresis | FAIL | FAIL | FAIL | a_rearm_exact, a_armed_exact; ports: a_pulse_exact | a_rearm_exact, a_armed_exact, a_pulse_exact |
| threshold - hysteresis DATA_W + 1 bits wide (wraps) | FAIL | FAIL | FAIL | a_rearm_exact, a_armed_exact; ports: a_pulse_exact | a_rearm_exact, a_armed_exact, a_pulse_exact |
| negation of the most negative sample wraps onto itself | FAIL | FAIL | FAIL | a_rearm_exact, a_armed_exact (small also a_pulse_exact); ports: a_pulse_exact | a_rearm_exact, a_armed_exact, a_pulse_exact |
| flush does not disarm (`flush \|` dropped from the armed update) | FAIL | FAIL | FAIL | a_disarmed_after_flush, a_armed_exact; ports: a_pulse_exact | a_armed_exact, a_pulse_exact (and a_flush_disarms) |
| a flushed sample is taken (`& ~flush` dropped) | FAIL | FAIL | FAIL | a_disarmed_after_flush, a_rearm_exact, a_armed_exact; ports: a_pulse_exact | a_armed_exact, a_rearm_exact, a_pulse_exact (and a_flush_disarms) |
| a pulse does not disarm (the fire term dropped from the armed update) | FAIL | FAIL | FAIL | a_disarmed_after_pulse, a_armed_exact; ports: a_pulse_exact | a_armed_exact, a_pulse_exact (and a_pulse_disarms, a_pulse_one_clock) |
| polarity taken from the pin, not the registered setting | FAIL | FAIL | FAIL | a_rearm_exact, a_armed_exact; ports: a_pulse_exact | a_armed_exact, a_pulse_exact, a_rearm_exact |

At depth 3 the disc_arming.default and .small base cases could not reach a pulse, and five of these
faults ended UNKNOWN there; at depth 8 every one is a FAIL.
