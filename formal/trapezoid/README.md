# Formal proofs of the trapezoidal filter

SymbiYosys proofs of the control properties of doc/trapezoid.rst (Verification plan, Proofs),
written from the specification. `make formal` runs them with the other blocks' proofs, in parallel
(`FORMAL_JOBS`), and fails unless every one ends PASS; `make formal-run-trapezoid/<proof>` runs one
(log in `$(BUILD)/formal/trapezoid/<proof>.log`); `make formal-slow` runs the slow one.

Every proof is complete: k-induction (smtbmc, `mode prove`, depth given) or abc pdr (`mode prove`,
complete without a depth), never a bounded check alone. A cover task (`mode cover`) passes only when
every cover statement of its harness is reached within its depth. The design is read with
`read_slang` from `rtl/opah_trapezoid.f` plus the harness; the harness instantiates the top or the
unit, keeps its own history registers and model, and asserts one expression per clock (immediate
assertions). Its first proof step is forced into reset; the design's flops start unconstrained, so
the base case shows that reset clears them. Asynchronous resets are modelled by `async2sync` (a
reset acts in the cycle rst_n is low). A proof step has one value of rst_n for the whole clock, so
a low rst_n is also low at the edge that ends its cycle: a pulse of rst_n that falls and rises
between two edges, which the specification allows, cannot be expressed here. The harness
assertions that read rst_n (latency's and energy's rst_n history, registered cycles and gates;
delay_pointer's and scale's gates and records) are exact for that model, where every reset is
seen at an edge; such a pulse is run by the top bench (case `reset_pulse`) with every checker
bound. At every size used here both delay lines are flop arrays
(`opah_ram_flop_array`, 4,096 bits or fewer): no macro model is read.

Parameter sets: "reduced" is the Makefile's `trapezoid_REDUCED` (DATA_W 8, RISE_MAX 8, FLAT_MAX 8,
DECAY_W 12, DECAY_FRAC 4, ENERGY_W 12, PEAK_MAX 31: S_W 25, SHIFT_MAX 20, lines of 8 x 8 and
16 x 9); "tiny" is DATA_W 4, RISE_MAX 1, FLAT_MAX 0, DECAY_W 1, DECAY_FRAC 0, ENERGY_W 2 (S_W 6,
SHIFT_MAX 5, both lines 2 words deep), with the PEAK_MAX given.

## Proofs in `make formal`

Times are wall-clock seconds of the last run, `make formal-run-trapezoid/<proof>` two at a time
(`-j2`) on 8 cores shared with other builds (load average about 25); the 25 tasks took 2 min 15 s
together. "Faults" names the planted faults (table below) that the task was run against; every one
of them ended FAIL or UNKNOWN there unless the fault table says PASS.

| proof | unit, parameters | property | depth, engine | time | result | faults |
|---|---|---|---|---|---|---|
| latency.reduced | opah_trapezoid, reduced | a_trap_latency: trap_valid in cycle c exactly when in_valid was high in t = c - 4, rst_n high in t - 2 .. c and flush low in t, t + 1, t + 2 (pins only). Also a_energy_with_trap (energy_valid only with trap_valid), a_outputs_quiet_in_reset (every output 0 while rst_n is low in any of c - 3 .. c), a_trap_holds and a_energy_holds (held outputs unchanged while their valid is low, outside reset), a_trig_orphan_sticky and a_config_error_sticky (each flag from the pins of c - 2: set by an orphan trigger or a clamped capture, cleared by a status_clear of the same pins unless set there) | 8, smtbmc yices | 4 | PASS | L1-L9 |
| latency.tiny | opah_trapezoid, tiny, PEAK_MAX 0 | as above | 8, smtbmc yices | 3 | PASS | L1-L9 |
| energy.reduced | opah_trapezoid, reduced (PEAK_MAX 31) | a_energy_event: the harness's own capture from the pins. The samples that reach the output (the latency rule), each with its pin trigger and the peak_delay captured (clamped) from the pins of the first registered cycle after reset or of a registered flush cycle, are taken in order: a trigger with no capture pending gives an event on its own sample (peak_delay 0) or makes one pending for peak_delay samples; the last of them is the energy sample; a flush (two cycles after its pins, when no sample reaches the output) or a reset drops the pending capture. energy_valid equals that event in every cycle. a_energy_pileup: with the event, energy_pileup is the mark of the triggers while pending or on the energy sample | abc pdr | 15 | PASS | E1-E8 |
| energy.small | as above, PEAK_MAX 5 (out-of-range pins 6 and 7) | as above | abc pdr | 3 | PASS | E1-E8 |
| energy.tiny | opah_trapezoid, tiny, PEAK_MAX 2 | as above | abc pdr | 3 | PASS | E1-E8 |
| energy.cover_small | as energy.small | reached: an event at peak_delay 0, one at PEAK_MAX, one with pile-up, a trigger on the energy sample, an event after a gap while pending, a flush and a reset each dropping a pending capture | cover 24, smtbmc yices | 5 | PASS | |
| scale.trap_reduced | opah_trapezoid_scale, WORD_W 25, OUT_W 8, FRAC 4, SHIFT_W 5 | a_scale_no_wrap: for every S word and every value of the shift port (0 .. 31, beyond SHIFT_MAX too) the registered output is min(max(v, MIN), MAX) with v = floor((S + c) / 2^T), T = FRAC + shift, c = 2^(T-1) (0 for T = 0), computed in the harness in 128-bit arithmetic; loaded with scale_load, held otherwise. a_scale_sat_exact: the flag is v outside [MIN, MAX]. a_scale_reset: both 0 in reset | 3, smtbmc bitwuzla | 3 | PASS | S1-S5 |
| scale.energy_reduced | as above, OUT_W 12 | as above | 3, smtbmc bitwuzla | 3 | PASS | S1-S5 |
| scale.energy_widest | as above, OUT_W 21 = S_W - DECAY_FRAC, the widest energy | as above | 3, smtbmc bitwuzla | 4 | PASS | S1-S5 |
| scale.trap_tiny | WORD_W 6, OUT_W 4, FRAC 0, SHIFT_W 3: T = 0 occurs | as above | 3, smtbmc bitwuzla | 3 | PASS | S1-S5 |
| scale.energy_tiny | as above, OUT_W 2 | as above | 3, smtbmc bitwuzla | 2 | PASS | S1-S5 |
| scale.trap_default | WORD_W 50, OUT_W 16, FRAC 8, SHIFT_W 6 (the default set) | as above | 3, smtbmc bitwuzla | 6 | PASS | S1-S5 |
| scale.energy_default | as above, OUT_W 24 | as above | 3, smtbmc bitwuzla | 8 | PASS | S1-S5 |
| delay_pointer.d4 | opah_trapezoid_delay_line, DELAY_MAX 4 (DEPTH 4), WIDTH 2 | with the harness's own write pointer (samples written since the restart, modulo DEPTH) and fill count: a_write_address (the RAM's write address is the pointer, in every cycle, and it writes exactly with line_write); a_read_exact (a RAM read exactly in a write clock with delay >= 2 and count + 1 >= delay); a_delay_pointer (every read at pointer + 1 - delay modulo DEPTH: delay - 1 behind the write of its clock, the prefetch of the next sample's partner); a_read_not_written (never the address written in that clock); a_partner_value (the partner of each written sample is the value written delay samples earlier, kept in the harness's own history of the last DELAY_MAX writes, or 0 while count < delay). Inputs free but for the block's rules: delay 1 .. DELAY_MAX, changed only in a restart clock or before the first write since the reset or restart, no write in a restart clock | abc pdr | 4 | PASS | D1-D9 |
| delay_pointer.d3 | as above, DELAY_MAX 3 (DEPTH 4: the largest delay below the depth) | as above | abc pdr | 3 | PASS | D1-D9 |
| delay_pointer.d2 | DELAY_MAX 2 (DEPTH 2) | as above | abc pdr | 3 | PASS | D1-D9 |
| delay_pointer.d1 | DELAY_MAX 1 (DEPTH 2: the bypass alone) | as above | abc pdr | 2 | PASS | D1-D9 |
| delay_pointer.d8 | DELAY_MAX 8 (DEPTH 8), WIDTH 2 | as above | abc pdr | 8 | PASS | D1-D9 |
| delay_pointer.d8_wide | DELAY_MAX 8, WIDTH 8: line 1 of the reduced set | as above | abc pdr | 35 | PASS | D1-D9 |
| delay_pointer.d16 | DELAY_MAX 16 (DEPTH 16), WIDTH 2 | as above | abc pdr | 67 | PASS | D1-D9 |
| delay_pointer.pointer_d16 | DELAY_MAX 16, WIDTH 9: line 2 of the reduced set, PARTNER 0 | as above without a_partner_value | abc pdr | 3 | PASS | D1-D9 |
| delay_pointer.induct_d4 | as d4, LEMMAS 1 | as d4, with helper invariants read by name: the fill counter is the harness's count, the bypass register the last value written, each of the last count words of the flop array the harness's history entry, the RAM's read data the next sample's partner | 12, smtbmc yices | 3 | PASS | D1-D9 |
| delay_pointer.induct_d16_wide | DELAY_MAX 16, WIDTH 9 (line 2 of the reduced set), LEMMAS 1 | as induct_d4 | 2, smtbmc yices | 57 | PASS | D1-D9 |
| delay_pointer.cover_d4, .cover_d3 | as d4, d3 | reached: a partner from the RAM at delay DELAY_MAX, one from the bypass, one after a gap, a partner zeroed after a restart that followed writes, the pointer wrapping with a RAM partner | cover 16, smtbmc yices | 3, 2 | PASS | |

## Slow proof (`make formal-slow`)

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| delay_pointer.d16_wide | opah_trapezoid_delay_line, DELAY_MAX 16, WIDTH 9 (line 2 of the reduced set), no helper invariants | as delay_pointer.d4 | abc pdr | 302 | PASS |

Run alone with `make formal-run-trapezoid/delay_pointer.d16_wide` while other builds used the
machine; its sby timeout is 1,000 s. induct_d16_wide proves the same at the same size in the main
list with the helper invariants.

Tried and not kept: delay_pointer at DELAY_MAX 256, WIDTH 16 (line 1 of the default set) by
k-induction with the helper invariants did not finish its induction step in 300 s (256 lemmas, each
a 256-way read of the harness's history); induct_d16_wide at depth 20 did not finish its base case
in 300 s (depth 16 reached).

## Concurrent SVA twins (tests/trapezoid/checkers)

| proof assertion | SVA twin | difference |
|---|---|---|
| latency: a_trap_latency | opah_trapezoid_checker.sv a_trap_latency | the same pin formula; the checker's rst_n history (and its record of registered cycles, which the sticky flags and the capture read) is also cleared by a fall of rst_n, for a pulse between two edges that the proof cannot express |
| latency: a_outputs_quiet_in_reset | a_outputs_quiet_in_reset | none: 0 while rst_n is low in any of the last four cycles |
| latency: a_energy_with_trap | a_energy_with_trap | none |
| latency: a_trap_holds, a_energy_holds | a_trap_holds, a_energy_holds | the checker skips the first cycle with rst_n high after a low; the proof checks it too |
| latency: a_trig_orphan_sticky, a_config_error_sticky | a_trig_orphan_sticky, a_config_error_sticky | none: the same pin formulas |
| energy: a_energy_event, a_energy_pileup | opah_trapezoid_checker.sv a_energy_event, a_energy_pileup | the checker rebuilds slots s1 to s3 and decides on slot s3, registering the event; the harness takes the samples in the cycle they reach the output (the latency rule) and drops a pending capture two cycles after the flush pins. The checker drops it only for a registered flush; a flush whose pins are not registered follows a reset that has already dropped it. Same events. The unit twin (opah_trapezoid_peak_checker.sv a_peak_load, a_peak_event, a_peak_pileup) is not proven on its own: the top proof covers the unit |
| scale: a_scale_no_wrap, a_scale_sat_exact | opah_trapezoid_scale_checker.sv a_scale_no_wrap, a_scale_sat_exact, a_scale_holds | the harness keeps the expected output register (load, hold, 0 in reset, so also a_scale_holds and a_scale_reset); 128-bit arithmetic against the checker's 64-bit with every v = 0 beyond T = 62 |
| delay_pointer: a_delay_pointer, a_read_exact | opah_trapezoid_delay_line_checker.sv a_delay_pointer, a_no_idle_read | the checker's a_no_idle_read is one direction (no read whose data would be ignored or come from the bypass); a_read_exact is both (no read missing either). The checker's a_delay_pointer also forbids a read in a restart clock; the proof assumes no write in a restart clock (the input stage empties the slot of a flush clock, and the unit bench never drives one), which makes that read impossible |
| delay_pointer: a_write_address | a_write_address | the proof checks the address in every cycle and that the RAM writes exactly with line_write; the checker in write clocks |
| delay_pointer: a_partner_value | a_partner_value | none: the checker keeps a shadow ring at its count, the harness a history of the last DELAY_MAX writes |
| delay_pointer: a_read_not_written | opah_ram_1r1w_checker.sv a_no_same_address_read (bound by opah_trapezoid_ram_bind.sv) | none |
| delay_pointer: assumptions (delay 1 .. DELAY_MAX, changed only with a restart or before the first write) | a_delay_range asserts the range | the checker does not check when the delay changes |

The checkers' a_trap_sat_range_end and a_energy_sat_range_end (the top) have no proof on the top;
scale.* proves the clamp on the unit.

## Planted faults

Each fault is one line changed in a copy of rtl/ (never in rtl/; the copies are not kept). The
tasks were run with `sby` from a folder whose `rtl/` is the copy. FAIL: a counterexample; UNKNOWN:
the induction step fails and the base case (depth 2) is too short to reach the fault, never a pass
(`make formal` counts it as a failure); PASS: the fault does not change the unit's behaviour at
those parameters (reason given). Assertions named are those the tools reported failing, over the
tasks of the row.

Latency proof (latency.reduced, latency.tiny):

| fault (one line) | reduced | tiny | failing assertions |
|---|---|---|---|
| L1 input stage: a flush keeps the sample of its own clock (`in_valid & ~flush` to `in_valid`) | FAIL | FAIL | a_trap_latency |
| L2 multiply: a flush keeps the sample in s2 (`& ~input_all_flush_s1` dropped from the take) | FAIL | FAIL | a_trap_latency |
| L3 accumulator: a flush keeps the sample in s3 (the same in the s take) | FAIL | FAIL | a_trap_latency |
| L4 reset synchronizer releases one edge early (`rst_sync_n <= 1'b1`) | FAIL | FAIL | a_trap_latency, a_config_error_sticky |
| L5 scale loads every clock (`else if (scale_load)` to `else`) | FAIL | FAIL | a_trap_holds |
| L6 no orphan flag in a flush clock (`& ~flush` added) | FAIL | FAIL | a_trig_orphan_sticky |
| L7 status_clear wins over a set (in opah_sticky: `(flags \| set) & ~clear`) | FAIL | FAIL | a_config_error_sticky, a_trig_orphan_sticky |
| L8 a flat clamp does not set config_error (the flat term dropped) | FAIL | FAIL | a_config_error_sticky |
| L9 energy load ignores a flush (`peak_take_s3` to `mult_peak_valid_s3` in the load) | FAIL | FAIL | a_energy_with_trap |

Energy proof (energy.reduced, .small, .tiny):

| fault (one line) | reduced | small | tiny | failing assertions |
|---|---|---|---|---|
| E1 event one sample late (`remaining == 1` to `== 0`) | FAIL | FAIL | FAIL | a_energy_event (small also a_energy_pileup) |
| E2 a flushed sample in s3 counts (`& ~input_all_flush_s1` dropped from peak_take_s3) | FAIL | FAIL | FAIL | a_energy_event |
| E3 a flush keeps the pending capture (`peak_state_q <= peak_state_q` in the flush branch) | FAIL | FAIL | FAIL | a_energy_event, a_energy_pileup |
| E4 a trigger on the energy sample does not mark pile-up (`\| mult_peak_trig_s3` dropped) | FAIL | FAIL | FAIL | a_energy_pileup |
| E5 peak_delay clamped to PEAK_MAX - 1 | FAIL | FAIL | FAIL | a_energy_event (small also a_energy_pileup) |
| E6 no capture on flush (`\| input_all_flush_s1` dropped from the capture) | FAIL | FAIL | FAIL | a_energy_event |
| E7 the pile-up mark forgets earlier triggers while pending (`peak_pileup_q \|` dropped) | FAIL | FAIL | PASS | a_energy_pileup; at PEAK_MAX 2 the mark is 0 at the only step that updates it |
| E8 a trigger on the energy sample starts a capture (`peak_state_next` PENDING on a trigger) | FAIL | FAIL | FAIL | a_energy_event (reduced also a_energy_pileup) |

Scale proof (scale.*):

| fault (one line) | trap_reduced | energy_reduced | energy_widest | trap_tiny | energy_tiny | trap_default | energy_default | failing assertions |
|---|---|---|---|---|---|---|---|---|
| S1 MAX rounded up wraps (`round_carry ? OUT_MAX :` dropped) | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | a_scale_no_wrap |
| S2 the fraction bits are not rounded away (T = shift) | FAIL | FAIL | FAIL | PASS | PASS | FAIL | FAIL | a_scale_no_wrap, a_scale_sat_exact; FRAC 0 in the tiny set |
| S3 negative range check one bit short (`[Q_W-1:OUT_W]`) | FAIL | FAIL | PASS | FAIL | FAIL | FAIL | FAIL | a_scale_no_wrap, a_scale_sat_exact; at OUT_W = S_W - FRAC no v lies below MIN |
| S4 MIN - 1 rounded up is flagged (`scale_sat_next = 1'b1` in the low branch) | FAIL | FAIL | PASS | FAIL | FAIL | FAIL | FAIL | a_scale_sat_exact; as S3 |
| S5 round half down (the rounding increment dropped) | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | a_scale_sat_exact, a_scale_no_wrap |

Delay-line proof (delay_pointer.*):

| fault (one line) | d4 | d3 | d2 | d1 | d8 | d8_wide | d16 | pointer_d16 | induct_d4 | induct_d16_wide | failing assertions |
|---|---|---|---|---|---|---|---|---|---|---|---|
| D1 no prefetch (read address without the `+ 1`) | FAIL | FAIL | FAIL | PASS | FAIL | FAIL | FAIL | FAIL | FAIL | UNKNOWN | a_delay_pointer (d2 also a_read_not_written); delay 1 never reads the RAM |
| D2 prefetch starts one sample late (`fill >= delay`) | FAIL | FAIL | FAIL | PASS | FAIL | FAIL | FAIL | FAIL | FAIL | UNKNOWN | a_read_exact; as D1 |
| D3 reads the RAM for delay 1 (`~line_delay_one` dropped) | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | a_read_exact, a_read_not_written |
| D4 a restart keeps the fill counter | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | UNKNOWN | a_partner_value; pointer_d16 a_read_exact; induct h_fill |
| D5 the fill counter saturates at DELAY_MAX - 1 | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | PASS | FAIL | UNKNOWN | a_partner_value; induct h_fill; the reads stay right, so pointer_d16 (no partner check) passes |
| D6 a restart keeps the write pointer | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | UNKNOWN | a_write_address |
| D7 the bypass register never loads | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | PASS | FAIL | UNKNOWN | a_partner_value; induct h_bypass; pointer_d16 has no partner check |
| D8 the flop array's read register loads every clock (in opah_ram_flop_array: `else if (rd_en)` to `else`) | FAIL | FAIL | FAIL | PASS | FAIL | FAIL | FAIL | PASS | FAIL | UNKNOWN | a_partner_value (a gap after the prefetch moves the read address with the pointer); induct h_read_data; d1 never reads the RAM |
| D9 delay 1 takes the RAM's data instead of the bypass | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | FAIL | PASS | FAIL | UNKNOWN | a_partner_value; pointer_d16 has no partner check |

## Limits of these proofs

- All proofs run at reduced sizes: the delay lines up to 16 words (line 2 of the reduced set, 9 bits
  wide), the top at the reduced and tiny sets. The default set is proven only for the scale
  (scale.trap_default, .energy_default); its line 2 (512 x 17) is macro tiles, which no proof reads.
- The top proofs (latency, energy) say nothing about the data: the filter's values are checked by
  the benches against the model (test-trapezoid-top), not here.
- The delay-line proofs assume the block's use of the unit: the delay in range, changed only with a
  restart or before the first write, and no write in a restart clock. The RTL does read the RAM in
  a restart clock that has a write (its read enable has no restart term); the data of that read is
  never used, and the block never writes in a restart clock.
- induct_d4 and induct_d16_wide read the line's fill counter, bypass register, read data and the
  flop array's words by name; a renamed signal fails at elaboration, never passes.
- energy.* proves the capture on the top from the pins; the capture unit alone (with its inputs
  free) has no proof of its own.
