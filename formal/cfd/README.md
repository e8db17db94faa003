# Formal proofs: constant-fraction discriminator

SymbiYosys proofs of the block's control properties and of its divider, written from doc/cfd.rst
(Verification plan, Pipeline, Interpolation and divider, Time base and stamp). `make formal` runs
them with the other blocks' proofs; `make formal-run-cfd/<proof>` runs one (log in
`$(BUILD)/formal/cfd/<proof>.log`). Every proof must end PASS: a failed, undecided (UNKNOWN),
timed-out or errored proof fails `make formal`.

Every proof is complete: k-induction (smtbmc, `mode prove`) at the depth given, or abc pdr
(`mode prove`, no depth), never a bounded check alone. A cover task (`mode cover`) passes only
when every cover statement of its harness is reached; it shows that the cases the proof speaks of
occur. The design is read with `read_slang` from `rtl/opah_cfd.f` plus the harness. A harness
instantiates the unit, keeps its own history registers and asserts one expression per clock
(immediate assertions); nothing in it uses `|->` or `##`. Its first proof step is forced into
reset and the design's flops start unconstrained, so the base case shows that reset clears them.
Asynchronous resets are modelled by `async2sync` (a reset takes effect in the cycle it is low).

In the whole-block harnesses the block's flops are out of reset in a cycle when rst_n was high in
that cycle and the two before (the reset synchronizer's release seen from the pin): the
specification's cycle r+1, the first whose pins are registered. A sample is *taken* in such a cycle
when in_valid is high and flush low; a reset loses every sample and event in flight.

Reduced set ("reduced" below): the specification's, DATA_W 8, DELAY_MAX 4, FRACTION_W 4,
FINE_W 4, WINDOW_MAX 15, MISSED_W 4, TIME_W 48 (C_W 13).

## Proofs in `make formal`

Times are wall-clock seconds of the last run: the fifteen tasks through
`make formal-run-cfd/<proof>`, two at a time (`make -j2`), on 8 cores shared with a layout run and
other builds (load average about 24); the fifteen took 81 s together.

| proof | unit, parameters | property | depth, engine | time | result | planted faults caught |
|---|---|---|---|---|---|---|
| trig.reduced | opah_cfd, reduced; reads the arming state, the s2 slot's valid and flush, the crossing and its pair by name | cfd_trig never high two clocks running (a_trig_single); high only in the clock after an ARMED evaluation of a valid, unflushed s2 slot (a_trig_armed); only for the sample taken on the pins TRIG_LATENCY = 3 clocks before, with no reset since (a_trig_latency); only when at least two valid samples (a sample below L and the arming sample) were evaluated since the last capture (reset, flush) or crossing, counted by the harness from the pins (a_trig_spacing); low in reset (a_trig_reset); every crossing gives the divider a legal pair a = c(n-1) > 0 >= c(n) (a_divider_pair_legal, the assumption of the divider proof). Lemmas: the state is a named one, READY and ARMED imply the harness's count | 10, smtbmc yices | 2 | PASS | T1 to T6, E6 |
| trig.reduced_pdr | as above, no lemmas | as above | abc pdr | 4 | PASS | T1 to T6 |
| trig.cover | as above | reached: a cfd_trig; two cfd_trig three clocks apart (the closest spacing); the earliest cfd_trig after reset, in cycle r+6 (the seventh clock with rst_n high) | cover 16, smtbmc yices | 3 | PASS | |
| event.reduced | opah_cfd, reduced; reads c(n) by name, and for the lemmas the time base, the event unit's stamp of the last sample and the arming unit's c(n-1) | with no reset between, time_valid in cycle c + FINE_W exactly when cfd_trig in cycle c, none otherwise (a_event_latency); then time_coarse is the stamp of sample n-1, or of n when c(n) = 0 (a_event_coarse), and time_gap is 1 exactly when the clock before n's pins cycle took no sample (a_event_gap), so events leave in order; time_coarse, time_fine and time_gap hold while time_valid is low (a_event_hold); all 0 in reset (a_event_reset). The stamps are the harness's own: its time base (0 in reset and the first clock out of it, 0 after time_clear, else +1) as the pins cycle of each taken sample saw it, not the block's stamp registers. Lemmas: the block's time base equals the harness's; the event unit's last stamp and the arming unit's c(n-1) equal the harness's | 14, smtbmc yices | 4 | PASS | B1, E1 to E4, T4 (and E5 by a lemma only, see below) |
| event.fine | as event.reduced | as event.reduced, and at each time_valid time_fine = floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W of its own crossing, with a = c(n-1) as the harness keeps it (from c(n) of the valid s2 slots, 0 after a capture) and the quotient by restoring division in the harness (a_event_fine) | 14, smtbmc bitwuzla | 36 | PASS | D1, D2, E1 to E4, E6, T4 |
| event.time8_pdr | opah_cfd, reduced but TIME_W 8; reads c(n) by name; no lemmas | as event.reduced | abc pdr | 23 | PASS | B1, E1 to E4, T4 |
| event.cover | as event.reduced | reached: a time event; a crossing with c(n) = 0; an event with time_gap; a crossing whose n-1 and n straddle a time_clear | cover 20, smtbmc yices | 4 | PASS | |
| divider.c13f4 | opah_cfd_divider, C_W 13, FINE_W 4; pins only | for every legal pair (a > 0 >= c(n), assumed when the start is high) entering in any clock, the quotient leaves exactly FINE_W + 1 edges after its start (FINE_W clocks after the input register, so FINE_W after cfd_trig in the block) with no reset between, and only then (a_divider_latency), equal to floor(2^FINE_W a / (a - c(n))) mod 2^FINE_W of the pair that entered (a_divider_quotient); it holds between divisions (a_divider_holds) and is 0 in reset (a_divider_reset). The harness keeps the pairs in a shift register of its own and forms the reference by restoring division (compare, subtract; no `/`) | 7, smtbmc bitwuzla | 15 | PASS | D1 to D5 (D4 UNKNOWN) |
| divider.c13f4_div | as above | as above, the reference by Yosys's `/` on the kept pair (a cross-check of the harness's restoring division) | 7, smtbmc bitwuzla | 15 | PASS | D1 to D5 (D4 UNKNOWN) |
| divider.staged_c13f4 | as above; reads every stage register by name | as above, the reference the harness's own pipelined restoring division (one step a stage, its trial value t_j = 2 r'_(j-1) - d and bits); lemmas: each valid stage of the block holds the harness stage's divisor, t_j as its partial remainder r_j, and bits; the harness's t_j in [-d, d) and its pair legal | 5, smtbmc yices | 3 | PASS | D1 to D5 |
| divider.staged_c13f10 | as above, C_W 13, FINE_W 10 | as above | 5, smtbmc yices | 7 | PASS | D1 to D5 |
| divider.staged_c25f10 | as above, C_W 25, FINE_W 10: the default widths | as above | 5, smtbmc yices | 16 | PASS | D1 to D5 |
| timebase.w48 | opah_timebase, TIME_W 48 | time_now is 0 in reset and in the first clock out of it; then 0 after a clock with time_clear, else the clock before's value + 1 modulo 2^TIME_W: it counts by one and clears only on time_clear or reset (a_timebase_count) | 4, smtbmc yices | 2 | PASS | B1 to B4 |
| timebase.w4 | opah_timebase, TIME_W 4 | as above | abc pdr | 1 | PASS | B1 to B4 |
| timebase.cover_w4 | as above | reached: a clear of a non-zero count; the wrap from all ones to 0 without a clear | cover 24, smtbmc yices | 2 | PASS | |

Depths: trig.reduced at 10 and event.* at 14 so that the base case reaches a second crossing and a
first time event after reset; the divider at FINE_W + 3 (pins only: every quotient the induction
step sees entered within it, and the base case reaches the first quotient) or 5 (staged: the
lemmas are 1-inductive; the base case reaches stage 2's register). At smaller depths the same
proofs pass but leave most planted faults UNKNOWN instead of FAIL.

## Slow proofs (`make formal-slow`)

None. Tried and left out (none of them is needed for the lists above):

- divider at C_W 13, FINE_W 10 and at C_W 25, FINE_W 10, pins only (no lemmas): with the
  restoring reference, k-induction at depth 12 did not finish in 600 s (yices at C_W 13,
  bitwuzla at C_W 25; yices at C_W 25 was stopped after 4 minutes); with the `/` reference,
  bitwuzla at depth 13 did not finish in 1,500 s at either width. The staged tasks prove both
  widths in seconds.
- divider.c13f4 by abc pdr: stopped after 5 minutes without a result.
- event by abc pdr at TIME_W 48: no result in 600 s; at TIME_W 8 it proves in about 25 s
  (event.time8_pdr), and event.reduced covers TIME_W 48 by k-induction with lemmas.

## Names read by name

A renamed signal makes a proof fail at elaboration, never pass.

- trig: `u_arming.arming_state_q`, `input_all_slot_s2.valid`, `.flush`, `arming_all_crossing_s2`,
  `arming_divider_a_s2`, `signal_arming_c_s2`.
- event: `signal_arming_c_s2`; lemmas (reduced, fine) `time_input_stamp_s0`,
  `u_event.event_prev_stamp_q`, `u_arming.arming_c_prev_q`.
- divider.staged_*: `div_valid_d0`, `div_a_d0`, `div_c_d0`, `g_stage[j].stage_valid_d`,
  `g_stage[j].stage_quot_d`, `g_stage[j].g_carry.stage_den_d`, `g_stage[j].g_carry.stage_rem_d`.

## Limits of these proofs

- The whole-block proofs run at the reduced set only; time_fine on the block (event.fine) only at
  C_W 13, FINE_W 4. The divider alone is proven at the defaults (divider.staged_c25f10), against
  the harness's pipelined restoring division; that restoring division equals `/` is shown at
  C_W 13, FINE_W 4 (divider.c13f4 against divider.c13f4_div, both against the block).
- The divider proofs assume a legal pair at every start; trig.reduced proves that the block's
  crossing gives one (a_divider_pair_legal), at the reduced set.
- event.reduced and event.fine lean on lemmas that read the block's time base, last stamp and
  c(n-1); event.time8_pdr shows the pins-level properties without lemmas, at TIME_W 8 only.
- The arming decisions themselves (which sample crosses, the window, missed) are not proven
  here: trig proves when cfd_trig may come, not that every crossing of the specification's table
  gives one. The arming checker's a_state_table and a_crossing_rule check that in simulation.
- Not proven formally: settings capture and clamping, the delay register, c(n) itself, the
  status flags and missed_count (their checkers and benches cover them).

## Concurrent SVA twins

Each proof's property is also concurrent SVA in tests/cfd/checkers/. Differences between the two,
from reading the checkers (they were not run against the planted faults below):

| proof | SVA twin | differences |
|---|---|---|
| trig | a_trig_single_armed (opah_cfd_arming_checker.sv) | The SVA asserts "not two running, and the clock before was an ARMED evaluation of a valid unflushed slot", as a_trig_single and a_trig_armed do. The proof adds the latency from the pins (a_trig_latency), the two-sample spacing counted from the pins (a_trig_spacing), silence in reset (the SVA is disabled in reset; the top checker's a_outputs_quiet_in_reset covers that) and the divider's legal pair (the divider checker's a_divider_inputs_legal is its twin). |
| event | a_time_event_per_trig (opah_cfd_checker.sv) | Same latency, order, coarse and gap rule. The SVA takes the stamps from the block's own s2 slot (stamp_s2), so a stamp registered from the wrong cycle (fault E4 below) would pass it; the proof takes them from the pins and its own time base. The SVA also checks that cfd_trig is the registered crossing; the proof reads the crossing only in trig. The hold rule is a_time_outputs_hold; time_fine against the quotient is the divider checker's a_divider_quotient at the unit, not on the block. |
| divider | a_divider_quotient (opah_cfd_divider_checker.sv) | Same quotient (the SVA by 64-bit `/` from a queue of the inputs), latency and hold (a_divider_latency, a_divider_quotient_holds). The SVA asserts the legal inputs (a_divider_inputs_legal); the proof assumes them and trig proves them on the block. |
| timebase | a_timebase_count (opah_cfd_checker.sv) | Same rule; the SVA is bound in the top and reads the time base behind the reset synchronizer, the proof is on opah_timebase alone with rst_n direct. |

## Planted faults

Each fault is one line changed in a copy of rtl/ under the build folder (never in rtl/; the
copies are not kept). The proof tasks were run with SymbiYosys from a folder holding that copy as
`rtl/` and the sby files and harnesses as `formal/cfd/`. FAIL: a counterexample; UNKNOWN: the
induction step fails and the base case is too short to reach the fault (a failure of
`make formal`, never a pass); PASS: not caught. The assertions named are those reported failing.

| id | fault (one line) | file | result | failing assertions |
|---|---|---|---|---|
| T1 | a crossing stays ARMED instead of going to WAIT | opah_cfd_arming.sv | trig.reduced FAIL, trig.reduced_pdr FAIL | l_armed_count; pdr: a_trig_spacing |
| T2 | WAIT goes to ARMED, not READY, on a sample below L | opah_cfd_arming.sv | trig.reduced FAIL, trig.reduced_pdr FAIL | l_armed_count; pdr: a_trig_spacing |
| T3 | a flush keeps the arming state (`= arming_state_q`) | opah_cfd_arming.sv | trig.reduced FAIL, trig.reduced_pdr FAIL | l_ready_count; pdr: a_trig_spacing |
| T4 | the reset synchronizer releases one edge early (`rst_sync_n <= 1'b1`) | opah_reset_sync.sv | trig.reduced, trig.reduced_pdr, event.reduced, event.fine, event.time8_pdr all FAIL | l_ready_count; pdr: a_trig_spacing; event: l_time_base; event pdr: a_event_coarse |
| T5 | cfd_trig sticks (`\| cfd_trig`) | opah_cfd_arming.sv | trig.reduced FAIL, trig.reduced_pdr FAIL | a_trig_single, a_trig_armed, a_trig_latency, a_trig_spacing |
| T6 | a crossing without c(n-1) > 0 (`arming_prev_positive_s2 &&` dropped) | opah_cfd_arming.sv | trig.reduced FAIL, trig.reduced_pdr FAIL | a_divider_pair_legal |
| E1 | time_valid one clock early (`event_valid_d[FINE_W-1]`) | opah_cfd_event.sv | event.reduced, event.fine, event.time8_pdr FAIL | a_event_latency (fine also a_event_fine, pdr also a_event_gap) |
| E2 | coarse choice swapped (n-1 for c(n) = 0, n otherwise) | opah_cfd_event.sv | event.reduced, event.fine, event.time8_pdr FAIL | a_event_coarse |
| E3 | gap flag inverted | opah_cfd_event.sv | event.reduced, event.fine, event.time8_pdr FAIL | a_event_gap |
| E4 | s2 stamp from the time base, not from s1 (`input_stamp_s2 <= time_input_stamp_s0`) | opah_cfd_input_stage.sv | event.reduced, event.fine, event.time8_pdr FAIL | l_last_stamp_taken; pdr: a_event_coarse |
| E5 | a flushed sample is taken into s1 (`& ~flush` dropped) | opah_cfd_input_stage.sv | trig.reduced PASS, trig.reduced_pdr PASS, event.time8_pdr PASS; event.reduced, event.fine FAIL | l_last_stamp_held only: equivalent at the pins (see below) |
| E6 | the divider's a is c(n), not c(n-1) | opah_cfd_arming.sv | event.fine FAIL, trig.reduced FAIL; event.reduced, event.time8_pdr PASS (they do not look at time_fine) | a_event_fine; a_divider_pair_legal |
| D1 | non-restoring step adds where it subtracts (sign of r_(j-1) not inverted) | opah_cfd_divider.sv | divider.c13f4, .c13f4_div, .staged_c13f4, .staged_c13f10, .staged_c25f10, event.fine all FAIL | a_divider_quotient; staged: l_stage_remainder (c13f4 also l_stage_bits); event.fine: a_event_fine |
| D2 | first stage with c(n) = 0 gives r_1 = a instead of -a | opah_cfd_divider.sv | all five divider tasks and event.fine FAIL | a_divider_quotient; staged: l_stage_bits, l_stage_remainder; a_event_fine |
| D3 | the subtraction's +1 below the LSB dropped (`1'b0` for `stage_subtract`) | opah_cfd_divider.sv | all five divider tasks FAIL | a_divider_quotient; staged: l_stage_remainder |
| D4 | the input register's valid sticks (`\| div_valid_d0`) | opah_cfd_divider.sv | staged_c13f4, staged_c13f10, staged_c25f10 FAIL; c13f4, c13f4_div UNKNOWN; event.reduced PASS | l_input_valid; c13f4: a_divider_latency, a_divider_quotient in the step (see below) |
| D5 | the stage registers' quotient bits load every clock (enable dropped) | opah_cfd_divider.sv | all five divider tasks FAIL | a_divider_holds |
| B1 | time_clear ignored (`time_next = time_now + 1`) | opah_timebase.sv | timebase.w48, .w4, event.reduced, event.time8_pdr FAIL | a_timebase_count; l_time_base; a_event_coarse |
| B2 | counts by 2 | opah_timebase.sv | timebase.w48, .w4 FAIL | a_timebase_count |
| B3 | time_clear loads 1, not 0 | opah_timebase.sv | timebase.w48, .w4 FAIL | a_timebase_count |
| B4 | reset value 1, not 0 | opah_timebase.sv | timebase.w48, .w4 FAIL | a_timebase_count |

Not caught, and why:

- E5 is equivalent at the pins: the flushed sample enters s1 and s2 with its flush flag, the
  arming unit and the delay register give the flush priority, and the stamp and gap it leaves in
  the event unit are overwritten before any crossing can use them (c(n-1) = 0 after the flush, so
  the first sample after it cannot cross). Only the event lemma on the unit's last stamp sees it.
- D4 is equivalent at the block's pins: once stuck, every stage recomputes the held input pair
  each clock, so the quotient register changes only when a new division reaches it, in the
  time_valid clock; time_valid comes from the event line, not from the divider's valid. The
  divider proofs see the unit's valid output: the staged tasks FAIL; the pins-only tasks end
  UNKNOWN because the base case (7 steps) ends before the stuck valid shows at the output.
