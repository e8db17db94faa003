# Formal proofs

SymbiYosys proofs of the block's key properties, written from doc/shaper.rst. `make formal` runs every
proof in the list below, in parallel (`FORMAL_JOBS`, default `nproc`), prints one line per proof and
`N passed, N failed`, and fails unless every proof ends PASS: a failed, undecided (UNKNOWN),
timed-out or errored proof is a failure. `make formal-slow` runs the proofs that take minutes each
(last table). Each proof builds into `build/formal/<proof>/` (log in `build/formal/<proof>.log`).

Every proof is complete: k-induction (smtbmc, `mode prove`) with the depth given, never a bounded check
alone. The design is read with `read_slang` from `rtl/opah_shaper.f` plus the harness; the harness
instantiates the unit, keeps its own history registers and asserts one expression per clock
(immediate assertions). Its first proof step is forced into reset; the design's own flops start
unconstrained, so the base case shows that reset clears them. Asynchronous resets are modelled by
`async2sync` (the reset takes effect in the cycle it is low).

Reduced widths: "reduced" below means DATA_W 4, COEF_W 6, COEF_FRAC 3, GUARD_W 1 (SAMPLE_W 5,
ACC_W 13). Where the proof reads internal names, they are the fixed ones (`active_coef_q`,
`state_*_q`, `loader_input_swap_s0`, `loader_section_shadow`, `cascade_slot`) and, where noted, the
Booth instances' ports and the section's adder outputs (`pre_term_s0`, `close_acc_s0`).

## Proofs in `make formal`

Run times are wall-clock seconds of the last run, all proofs in parallel on 8 cores shared with other
builds (the whole run took 3 min 48 s; alone, most proofs take 5 to 60 s).

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| latency.sections3 | opah_shaper, reduced, SECTIONS 3 | out_valid is adc_valid LATENCY clocks earlier, except samples taken in reset or its release (rst_n high in c-2, c-1 and c for a capture in cycle c) and samples in flight at a flush edge; out_ovr is the ovr of that same sample (none lost, added or moved); out_data, out_ovr, out_sat hold when out_valid is low | 10, smtbmc yices | 158 | PASS |
| latency.sections1 | as above, SECTIONS 1 | as above | 10, smtbmc yices | 10 | PASS |
| swap_biquad.section0 | opah_biquad, reduced, INPUT_FRAC_W 0 | active set changes only at a marker edge and then equals the shadow slice; reset set is passthrough; closing multiplies take the active b0, a1 (also in a marker cycle); the pre-term multiplies take the shadow b1, b2, a2 in a marker cycle and the active ones otherwise, on (x, x1, y1) for a valid slot and (x1, x2, y2) for an empty marker slot; epoch: the b1, b2, a2 that formed state_pre_term_q are always the active set's (or P is 0 after reset or flush); state shifts on a valid sample, holds on an empty slot (P reloads only with a marker), clears on flush; outgoing valid, swap and data (y1) | 3, smtbmc yices | 10 | PASS |
| swap_biquad.later | as above, INPUT_FRAC_W 1 (internal-format input) | as above | 3, smtbmc yices | 10 | PASS |
| swap_shaper.sections3 | opah_shaper, reduced, SECTIONS 3 | a commit accepted in cycle c: section k holds, while sample t is in its incoming slot (cycle t+1+k), the set in effect on the pins in cycle t (new sets from the shadow as it stands in cycle c+1, so a bit loaded with the commit counts); the marker is in section k's slot k+1 cycles after the commit; coef_busy is high exactly in c+1 .. c+SECTIONS; an accepted commit needs coef_commit and not busy; the shadow sets do not change while busy | 10, smtbmc yices | 169 | PASS |
| swap_shaper.sections1 | as above, SECTIONS 1 | as above | 10, smtbmc yices | 8 | PASS |
| saturation.clamp_section0 | opah_biquad, default widths (16, 27, 24, 12), INPUT_FRAC_W 0 | the sample registered in y1 and the outgoing slot is round half up of the section's accumulator, then clamped: inside [Y_MIN, Y_MAX] the rounded value, above it exactly Y_MAX, below it exactly Y_MIN (the range end on the side of the sum's sign, never a wrapped value); the slot's sat is the incoming sat or the clamp and ovr travels with the sample; the status pulse is a valid, unflushed, clamped sample | 2, smtbmc bitwuzla | 184 | PASS |
| saturation.clamp_later | as above, INPUT_FRAC_W 12 | as above | 2, smtbmc bitwuzla | 182 | PASS |
| saturation.range_section0 | opah_biquad, reduced, INPUT_FRAC_W 0 | as clamp, and the pre-term register stays within three products' range, +-3 x 2^(COEF_W+SAMPLE_W-2), so the closing sum cannot wrap ACC_W | 2, smtbmc bitwuzla | 149 | PASS |
| saturation.range_later | as above, INPUT_FRAC_W 1 | as above | 2, smtbmc bitwuzla | 148 | PASS |
| trigger_disc | opah_trigger_disc, DATA_W 16 | trig_pulse never high two clocks running, never while rst_n is low or in the clock after, only for a valid unflushed sample at the same edge | 4, smtbmc yices | 145 | PASS |
| trigger_shaper | opah_shaper, reduced, SECTIONS 3 | trig_pulse never two clocks running and only with out_valid; every output pin is 0 until rst_n has been high four cycles (reset, the synchronizer's two edges, the first capture) | 10, smtbmc yices | 160 | PASS |
| arith.contract_4x4, _4x6, _5x6 | opah_booth_pp + opah_csa_tree + `+`, MCAND x MPLIER 4x4 (PROD_W 10, for mac_4x4), 4x6 (12) and 5x6 (13): the widths of the reduced biquad's multiplies | rows plus the sign constant, summed by `+` and by the tree and one adder, equal +-mcand*mplier (free negate) mod 2^PROD_W; the product is within +-2^(MCAND_W+MPLIER_W-2) | 1, smtbmc bitwuzla | 8, 10, 14 | PASS, PASS, PASS |
| arith.contract_6x6, _7x7 | as above, PROD_W = MCAND_W + MPLIER_W + 2 | as above | 1, smtbmc bitwuzla | 20, 33 | PASS, PASS |
| arith.mac_4x4 | two Booth multiplies 4x4, PROD_W 10 | with the Booth contract assumed for both multiplies (proven at 4x4 by arith.contract_4x4), their rows, a free addend and the merged constant in one tree and one `+` equal the multiply-add; the tree alone keeps the sum of free rows at 1, 2 and 5 rows | 1, smtbmc bitwuzla | 61 | PASS |

## Slow proofs (`make formal-slow`)

| proof | unit, parameters | property | depth, engine | time | result |
|---|---|---|---|---|---|
| saturation.range_default_section0 | opah_biquad, default widths, INPUT_FRAC_W 0 | as saturation.range | 2, smtbmc bitwuzla | 243 | PASS |
| saturation.range_default_later | as above, INPUT_FRAC_W 12 | as above | 2, smtbmc bitwuzla | 264 | PASS |
| saturation.exact_section0 | opah_biquad, DATA_W 4, COEF_W 4, COEF_FRAC 2, GUARD_W 1, INPUT_FRAC_W 0 | as saturation.range, with the sum computed in the harness as b0 x + P - a1 y1 with exact `*` products of the active set and the registered P | 2, smtbmc bitwuzla | 272 | PASS |
| saturation.exact_later | as above, INPUT_FRAC_W 1 | as above | 2, smtbmc bitwuzla | 358 | PASS |
| arith.contract_8x8 | as arith.contract_6x6, 8x8 | as above | 1, smtbmc bitwuzla | 252 | PASS |

Slow proofs run alone after `make formal`, 8 cores shared with other builds (the run took 6 min).

Not in either list: the multiply-add at 4x6 (`mac_4x6`, 14 rows of 12 bits in one tree) timed out at
400 s and was removed; 10x9 and the default widths were not attempted for the multiply-add.

## Limits of these proofs

- SAT/SMT solvers prove multiplier and carry-save-tree equivalence only at small widths here: one
  Booth multiply through its tree against `*` took about 1 s at 6x6, 13 s at 7x7 and 140 s at 8x8
  (bitwuzla, alone on the machine); a carry-save tree of 8 free rows against a plain sum did not
  finish in 100 s at 11 bits, and the two-product multiply-add finished only at 4x4 (8 rows). So the
  arithmetic is proven at the widths in the tables, not at 10x9 or the default 28x27; the arith unit
  bench checks the default widths by simulation.
- The biquad proofs split the section: the routing of coefficients and operands and the state rules
  (swap_biquad, reduced widths), the round-and-clamp of the section's own accumulator
  (saturation.clamp, default widths) and the pre-term range (saturation.range); the accumulator
  against exact `*` products only at COEF_W 4 (saturation.exact, slow).
  That every output sample is the direct-form-I sum of one set follows from these rules by induction
  over the samples; the solver does not check that composition in one proof.
- The swap_biquad and swap_shaper proofs read the Booth instances' ports and the loader's accepted
  commit by name; a renamed instance makes them fail at elaboration, never pass.
- The loader's own commit check (count, bad frame, busy refusal) is not proven here; the loader bench and
  its checker test it. swap_shaper takes the loader's accepted commit as given.

## Concurrent SVA twins (run by the Verilator benches)

| property | checker |
|---|---|
| fixed latency | tests/shaper/checkers/opah_shaper_checker.sv (out_valid against the valid history) |
| set never changes mid-sample, cascade | tests/shaper/checkers/opah_shaper_checker.sv (marker, busy window, per-section swap edge), tests/shaper/checkers/opah_coef_loader_checker.sv (busy window, shadow stable while busy) |
| set never changes mid-sample, section | tests/shaper/checkers/opah_biquad_checker.sv (active set changes only at a marker, pre-term epoch) |
| saturation never wraps | tests/shaper/checkers/opah_biquad_checker.sv (output range, clamp direction, closing sum against `*`) |
| trigger one clock, silent in reset | tests/shaper/checkers/opah_trigger_disc_checker.sv, tests/shaper/checkers/opah_shaper_checker.sv |
| arithmetic | no SVA checker; tests/shaper/unit/arith (bench against `*`) and the closing-sum property in opah_biquad_checker.sv |

The latency proof's out_ovr tag and the trigger_shaper rule that every output pin is 0 in reset and
in the cycle after release are twinned by `a_output_tag` and `a_outputs_quiet_in_reset` in
tests/shaper/checkers/opah_shaper_checker.sv; both fired on a planted fault in a copy of the output stage.
The arithmetic has no SVA twin: the arith bench checks it by simulation instead.
