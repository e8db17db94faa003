# opah-shaper

Signal-processing blocks for one channel of a detector front-end ASIC (sky130hd, one 25 MHz
clock), in hand-written synthesizable SystemVerilog. Each block is a block of its own: its own
top, file list, specification, reference model, benches, checkers, proofs and flow settings, and
it is usable without the others. No block has a register bus: settings are static pins, captured
at reset release and on flush.

| block | top | specification | what it does |
|---|---|---|---|
| shaper | `opah_shaper` | `doc/shaper.rst` | sixth-order IIR pulse shaper: three direct-form-I biquads, each closing its feedback sum in one cycle with a written-out radix-4 Booth and carry-save datapath; one sample per clock, 5 clocks from ADC sample to output and threshold trigger; Q2.24 coefficients on a three-pin serial loader, swapped in whole between samples |
| readout | `opah_readout` | `doc/readout.rst` | zero-suppressing readout buffer: keeps PRE samples before and POST after each trigger in a ring of SRAM macro tiles, extends the window on retriggers up to MAX_EVENT, drops whole events when the host reads too slowly, and streams each event (header, 48-bit stamp, samples two a word) over a back-pressured 32-bit interface |
| trapezoid | `opah_trapezoid` | `doc/trapezoid.rst` | trapezoidal energy filter with pole-zero correction (recursive form after Jordanov and Knoll), exact modular accumulators, output scaling with saturation, and the energy taken at a programmable peaking delay after each trigger |
| cfd | `opah_cfd` | `doc/cfd.rst` | constant-fraction timing discriminator: c(n) = f x(n) - x(n-D), arming, crossing and window, and the sub-sample time from a pipelined non-restoring divider that takes a new crossing every clock |
| pileup | `opah_pileup` | `doc/pileup.rst` | pile-up rejector: one decision per trigger not dropped by a flush or reset (piled up when another trigger lies within PRE_WINDOW before or POST_WINDOW after it, vetoed while `veto` or its hold-off is on) with the trigger's 48-bit stamp, POST_WINDOW + 4 clocks after the trigger; a per-clock record line gives the fixed latency; real time, live time and the trigger counts on saturating counters |
| baseline | `opah_baseline` | `doc/baseline.rst` | baseline restorer: the exact mean of the last 2^N admitted samples (a running sum over a window of SRAM macro tiles), admission gated by trigger hold, self-gating on abs(x - baseline) and a PRE_GUARD-deep line from which a trigger withdraws the samples before it; a shut limit that restarts the window once SHUT_LIMIT samples have self-gated outside trigger holds with no admission between, so the estimate follows a baseline step, with or without triggers, unless they come closer than H + 2 clocks apart; the restored sample rounded half up and saturated, PRE_GUARD + 3 clocks after its input |

Shared units, listed in the file list of every block that uses them: `opah_reset_sync`,
`opah_sticky`, `opah_sat_counter`, `opah_timebase`, `opah_booth_pp`, `opah_csa_3to2`,
`opah_csa_tree` (with the Booth sign constant in `opah_pkg`), and the RAM wrapper
`opah_ram_1r1w` with its two implementations, `opah_ram_flop_array` (up to 4,096 bits) and
`opah_ram_sky130_tiles` (tiles of the kit's `sram_1rw1r_32_256_8_sky130`).

## Layout of the repository

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file; `opah_<block>.f` is the file list every tool reads for a block (package first), `opah_<block>.vlt` its Verilator waiver file (every waiver with its reason) |
| `doc/` | one specification per block (reStructuredText): the contract |
| `tests/` | `tests/<block>/`: reference model, cases, checkers, unit and top-level benches, coverage lists, the shaper's mutant table and gate-level benches; `tests/common/`: bench code shared by blocks and the project's own model of the SRAM macro; `tests/mutants/`: the mutant runner (see `tests/README.md`) |
| `formal/` | `formal/<block>/`: SymbiYosys proofs with a README each |
| `flow/` | `flow/<block>/`: OpenROAD flow settings and constraints; shared settings, the report script and the SRAM macro preparation (see `flow/README.md`) |

## Build and test

Tools: Verilator 5.052, slang, Verible, Yosys 0.69 with read_slang, SymbiYosys with yices,
bitwuzla and abc, eqy, Python 3.11 with NumPy and SciPy (`pip install -r tests/requirements.txt`);
ccache is used for the benches' C++ builds where it is installed.

The test command, which CI (`.ci/run`) runs:

```
make lint test elab formal coverage mutants
```

`.ci/run` from a clean clone with an empty HOME passed in 37 min 22 s on this project's 8-core
machine (2026-12-20, on the tree as committed but for documents and a comment): lint, 34 benches,
elab, 108 proofs, coverage of the six blocks and the shaper's 30 mutants; it wrote 24 GB under
`build/`.

Every target covers every block of `BLOCKS` in the Makefile; `make lint-block-<b>`,
`make test-block-<b>`, `make elab-block-<b>`, `make coverage-block-<b>` and
`make mutants-block-<b>` run one block, `make test-<bench>` one bench and
`make formal-run-<b>/<proof>` one proof.

- `make lint`: Verilator `--lint-only -Wall` and slang `-Wextra -Werror` on each block at its
  default and its reduced parameter set, and the Verible format check on every SystemVerilog file.
- `make test`: each block's model checks, unit benches and top-level bench, all with assertions
  on and from random initial state, on fixed seeds; the blocks run side by side, each block's
  benches in turn, and the run ends with a `N passed, N failed` line.
- `make elab`: Yosys reads each block at both parameter sets and fails on a latch, a
  combinational loop, an undriven or multiply driven net, or a register initial value.
- `make formal`: every block's complete SymbiYosys proofs (`make formal-slow` runs the ones that
  take minutes each).
- `make coverage`: line and branch coverage of each block's RTL, toggle coverage of its flop bits
  and its test plan's cover points, the blocks side by side; fails below 90 %.
- `make mutants`: the shaper's 30 one-line faults (`tests/shaper/mutants/mutants.tsv`), each on a
  copy of `rtl/`; the companion blocks have no mutant table yet and are reported as not run.

Outside CI: `make synth-<b>` and `make pnr-<b>` (OpenROAD flow, needs `FLOW_HOME` and
`PDK_ROOT`), `make gatelevel` (the shaper's synthesized netlist in Icarus from unknown values and
in Verilator) and `make mutants-top` (every shaper mutant against the top-level bench alone).

## Targets and figures

Each figure names the make target that measured it; "last measured" is the run recorded when
the figure was written here.

### shaper

| target | requirement | last measured | measured by |
|---|---|---|---|
| throughput | one sample per clock | 3000 outputs in 3000 cycles, 1.000 samples/clock | `make test` (`test-top`, throughput case) |
| latency adc_valid to out_valid and to trig_pulse | no more than 6 clocks | 5 clocks for every sample of every case (the specification's fixed 5) | `make test` (`test-top`) |
| accuracy against SciPy float64 `sosfilt`, stable filters, outside saturation | within 2 LSB | met within the range the specification guarantees (its bound 0.5 + E at most 2 LSB): 0.646 LSB largest over six filters (`rc6_tau5us`; `butterworth_50k_dc` 0.549, `tone_butterworth_20k` 0.525, whose bound 1.43 LSB is the largest). **Missed beyond it:** 3.26 LSB on `rc6_tau20us` (RC^6, tau = 20 us, bound 3.37 LSB), a known missed target (Known issues) | `make test` (`test-top`, `tests/shaper/top/accuracy.py`) |
| timing at 25 MHz | no negative setup or hold slack at the slow and fast corners | after routing and extraction with the kit's nominal rules, `-max` and `-min` delays on every port: setup +6.42 ns (slow), hold +0.224 ns (fast), +0.194 ns (slow); every net routed, 0 DRC violations | `make pnr-shaper` (2026-12-19) |
| code coverage | 90 % lines and branches | 100 % lines (158/158), 100 % branches (78/78), 16/16 cover points | `make coverage` |
| flop-bit toggle coverage | 90 % | 100 % (1462/1462) | `make coverage` |
| mutants | 30 one-line faults, each caught | 29 killed at run time, 1 proved equivalent; the top-level bench alone kills 28 | `make mutants`; `make mutants-top` |

### readout

| target | requirement | last measured | measured by |
|---|---|---|---|
| input never refused | every valid sample accounted for | every valid sample of every case written, lost to a full ring, flushed or in reset, each count equal to the model's | `make test` (`test-readout-top`) |
| readout rate, out_ready high | at least two samples a clock on the sample words | 2.000 samples/clock on the sample words of even-length events at both parameter sets; 1.000 sample words/clock over all events (an odd-length event's last word carries one sample) | `make test` (`test-readout-top`) |
| latency, trigger sample to first word, buffer empty, out_ready high | printed | POST + 4 clocks for every isolated trigger (4 to 771 clocks at the defaults) | `make test` (`test-readout-top`) |
| stream exact | every event whole, in order, drops counted exactly, no hang under any out_ready pattern | every output every cycle equal to the model's in all 24 cases at both parameter sets; 802 + 561 events read, 2426 + 334 dropped, each as the model | `make test` (`test-readout-top`) |
| timing at 25 MHz | no negative slack | +16.86 ns worst setup (slow), +0.090 ns worst hold (fast, an input port into its flop, before clock tree and hold repair) after synthesis with the four macros | `make synth-readout` |

### trapezoid

| target | requirement | last measured | measured by |
|---|---|---|---|
| throughput | one sample per clock | 1.000 samples/clock | `make test` (`test-trapezoid-top`) |
| trapezoid latency | fixed, at most 4 clocks | 4 clocks for every sample | `make test` (`test-trapezoid-top`) |
| energy latency | peaking delay plus a fixed pipeline | peak_delay + 4 clocks for every event without a valid gap | `make test` (`test-trapezoid-top`) |
| accuracy against the float64 convolution, outside saturation | within 1 LSB | 0.500 LSB, trapezoid and energy, both parameter sets | `make test` (`test-trapezoid-top`) |
| flat top with matched decay | flat to 1 LSB | span 0 LSB, tail 0 LSB | `make test` (`test-trapezoid-top`, exp_matched) |
| timing at 25 MHz | no negative slack | +11.84 ns worst setup (slow), +0.090 ns worst hold (fast, an input port into its flop, before clock tree and hold repair) after synthesis with the two macros | `make synth-trapezoid` |

### cfd

| target | requirement | last measured | measured by |
|---|---|---|---|
| throughput | one sample per clock | every sample judged one clock after the last, 71,538 at the defaults | `make test` (`test-cfd-top`) |
| cfd_trig latency | fixed, at most 3 clocks after the crossing sample | 3 clocks for every crossing | `make test` (`test-cfd-top`) |
| time-event latency | fixed | 10 clocks after cfd_trig at the defaults (4 at the reduced set) | `make test` (`test-cfd-top`) |
| fine time against the float64 interpolation of the same samples | within 1 LSB | 0.9987 LSB largest (truncation: never negative) | `make test` (`test-cfd-top`) |
| amplitude walk, CR-RC^4 pulse, peaking time 8 samples, 1:20 amplitudes, D = 3, f = 0.5 | at most 0.05 sample | 0.00029 sample, both polarities | `make test` (`test-cfd-top`) |
| timing at 25 MHz | no negative slack | +22.42 ns worst setup (slow), +0.090 ns worst hold (fast, an input port into its flop, before clock tree and hold repair) after synthesis | `make synth-cfd` |

### pileup

| target | requirement | last measured | measured by |
|---|---|---|---|
| one decision per trigger not dropped by a flush or reset, in order | exactly one | 16,438 + 5,032 triggers decided once each in trigger order over 21 cases at the default and the reduced set; every trigger dropped by a flush or a reset as the model's trigger list | `make test` (`test-pileup-top`) |
| decision latency | fixed, POST_WINDOW plus a small constant | POST + 4 clocks for every decision (4 to 1,027 clocks at the defaults), measured from the trigger's pins cycle | `make test` (`test-pileup-top`) |
| decisions and counters exact | every output every cycle as the model | all 21 cases at both sets, also against the rules rebuilt from the pins by the bench | `make test` (`test-pileup-top`) |
| accepted fraction, random trigger trains | printed beside the model's | 0.7987, 0.3249, 0.0297 of the non-vetoed decisions at p = 0.02, 0.1, 0.3 a clock (model the same; (1 - p)^(PRE + POST) 0.8171, 0.3487, 0.0282) | `make test` (`test-pileup-top`) |
| timing at 25 MHz | no negative slack | +29.42 ns worst setup (slow), +0.090 ns worst hold (fast, an input port into its flop, before clock tree and hold repair) after synthesis | `make synth-pileup` |

### baseline

| target | requirement | last measured | measured by |
|---|---|---|---|
| throughput | one sample per clock | 1.000 outputs per sample (81,410 + 17,847 samples out at the default and reduced sets, runs of up to 30,000 back-to-back clocks) | `make test` (`test-baseline-top`) |
| latency | PRE_GUARD plus at most 3 clocks, fixed | PRE_GUARD + 3 clocks for every sample, PRE_GUARD 0 to 31 | `make test` (`test-baseline-top`) |
| bit-exact against the model | every output every cycle | all 19 cases at both sets | `make test` (`test-baseline-top`) |
| baseline against the injected drift | printed beside the model's | largest deviation 33.36 LSB (ramp) and 182.11 LSB (sine) at the defaults, 0.625 and 0.750 LSB at the reduced set, each the model's figure (Known issues) | `make test` (`test-baseline-top`) |
| follows the baseline after a step or a drift through a long hold, with or without triggers, unless they come closer than H + 2 clocks apart (the specification's Shut limit) | admissions resume and every sample from the bound on (the SHUT_LIMIT-th counted sample, then 2^N admissible ones), outside the trigger spans, restored within T of zero | met: `shut_step` (a step of 4 T), `shut_drift` (0.05 LSB a clock through a hold of 1,023 clocks) and `shut_triggers` (the step with a triggered pulse every 1,000 samples) restored within T from exactly their bounds (pins cycles 4,517, 5,592 and 4,921 at the defaults, 445, 472 and 512 at the reduced set), largest abs(out_data) after them 8, 8 and 9 LSB (T = 30) and 2, 4 and 2 LSB (T = 8) | `make test` (`test-baseline-top`) |
| timing at 25 MHz | no negative slack | +18.36 ns worst setup (slow), +0.090 ns worst hold (fast, an input port into its flop, before clock tree and hold repair) after synthesis with the two macros | `make synth-baseline` (2026-12-20) |

### Proofs and coverage, every block

| block | proofs in `make formal` (`formal-slow`) | lines | branches | flop-bit toggles | cover points |
|---|---|---|---|---|---|
| shaper | 28 (5) | 100 % (158/158) | 100 % (78/78) | 100 % (1462/1462) | 16/16 |
| readout | 12 (2) | 100 % (399/399) | 100 % (172/172) | 94.8 % (1215/1281) | 32/32 |
| trapezoid | 25 (1) | 100 % (267/267) | 100 % (111/111) | 100.0 % (4553/4554) | 27/27 |
| cfd | 15 (0) | 100 % (251/251) | 100 % (102/102) | 96.2 % (1498/1557) | 33/33 |
| pileup | 7 (0) | 100 % (202/202) | 100 % (85/85) | 98.7 % (4348/4407) | 39/39 |
| baseline | 21 (1) | 100 % (274/274) | 100 % (111/111) | 99.9 % (981/982) | 34/34 |

Proofs: `make formal` (each block's `formal/<b>/README.md` gives every proof's parameters,
engine, time and the planted faults it was shown to catch). Coverage: `make coverage`; targets
90 % of lines and branches (the requirement for every block) and 90 % of flop-bit toggles (the
shaper's release requirement, applied to every block); the excluded flop bits, each with its
reason, are in `tests/<b>/coverage_exclusions.txt` (for readout, cfd and pileup: the time base's
and the stamps' bits 16 to 47, which no bench of sensible length can move; for pileup also the
counters' bits 16 to 31).

## Shaper release 1.1

Released 2026-12-19. What changed from release 1.0 (the same day): 17 guard bits in the internal
sample instead of 12 (SAMPLE_W 33, ACC_W 62), so the 2 LSB accuracy holds for filters with poles
near DC within the specification's guaranteed range (at 12 the reference model's arithmetic errs
by 6.00 LSB on `rc6_tau5us`); earliest-arrival (`-min`) port delays of their own instead of the
8 ns setup budget, counted from the neighbouring block's clock, so the port hold checks are real;
the kit's nominal extraction rules actually used (release 1.0's figures came from the platform's
rules file, another library's). Figures, each with the make target that measured it:

| check | result | measured by |
|---|---|---|
| layout to the end | every net routed, 0 detailed-route DRC violations, 0 antenna violations; 53,300 logic cells, 464,687 um^2 (35 % of a 1,160 x 1,160 um core) | `make pnr-shaper` (2026-12-19, `flow/shaper/README.md`) |
| timing after routing and extraction (kit's nominal OpenRCX rules, named by the extraction log), 40 ns, `-max` and `-min` delays on every port counted from the neighbour's clock (`clk_neighbour`, 0.8 ns latency) | setup +6.42 ns slow, +29.16 ns fast; hold +0.194 ns slow, +0.224 ns fast; 52 hold buffers from the repair after clock-tree synthesis, on input ports | `make pnr-shaper` (`flow/report.tcl`, final stage) |
| gate-level, the layout run's synthesized netlist | Icarus from unknown values: every control output known after reset, 700 cycles as the model; Verilator: all thirteen default-set top-level cases as the model (`reset_pulse` with its pulses inside a cycle), latency 5, 1.000 samples/clock | `make gatelevel` |
| throughput, latency, accuracy | 1.000 samples/clock; 5 clocks; 0.646 LSB largest against SciPy `sosfilt` over six filters | `make test` (`test-top`) |
| proofs | 28 in `make formal` (5 more in `make formal-slow`), loader commit check and discriminator arming among them, each with its SVA twin | `make formal` |
| coverage | 100 % lines, branches and flop-bit toggles; 16/16 cover points | `make coverage` |
| mutants | 29 of 30 killed, 1 proved equivalent; 28 killed by the top-level bench alone, the other two in code the block never elaborates | `make mutants`, `make mutants-top` |

Not run for the release: a sign-off DRC and LVS of the GDS (the router's own DRC is the check;
`make lvs` does not work on this platform), a gate-level run of the routed netlist with its
delays, and power or IR-drop analysis beyond the flow's own report. The two `formal-slow` tasks
`saturation.exact_*` and `arith.contract_8x8` fix their own widths and were not run again for the
new guard bits. What remains is in Known issues.

## Known issues

- Arithmetic proofs at small widths only: Booth and carry-save against `*` is proved up to 7x7
  in `make formal` (8x8 in `make formal-slow`) and the two-product multiply-add at 4x4; larger
  widths did not finish. At the default widths the datapath is checked by simulation
  (`test-arith`, `test-biquad`, `test-top`), not proved. The trapezoid's pole-zero multiply is
  checked by simulation (`test-trapezoid-mult`, exhaustive at the reduced widths), not proved.
- The shaper section's full DF-I equation is proved only in pieces (operand and coefficient
  selection, epoch, round and clamp, pre-term range); the composition over samples is argued, not
  proved.
- The loader's proofs at COEF_W 27 use two lemmas that read `bit_count_q` and `frame_bad_q` by
  name; no cover task reaches a saturated counter at the default widths (a frame is 405 loads).
- Line coverage says nothing about continuous assignments: Verilator puts no coverage point on
  them, so `opah_booth_pp`, `opah_csa_3to2` and the block tops have none. Expression coverage is
  not run; toggle coverage counts flop bits only.
- The top-level benches pulse the synchronized reset net once before the first clock edge: with
  random initial values a reset that is low from time zero has no falling edge in simulation, so
  edge-triggered flops would keep random values until the first edge.
- Each block's reference model and its second reading (`tests/<b>/model/check_model.py`) come
  from one reading of the specification by one author; the RTL benches are the independent check
  of that reading.
- The shaper's worst-case error bound (`tests/shaper/model/reference.py`) sums the impulse
  response over 80 time constants and does not bound the tail beyond.
- Missed target, known failing test: the shaper's 2 LSB accuracy holds only where the
  specification's worst-case bound 0.5 + E is at most 2 LSB (the sum of the sections' ||g_k||_1
  at most 393,216: for instance an RC^6 shaper of unity DC gain up to tau = 14 us, a sixth-order
  Butterworth low-pass down to 16 kHz). Beyond that range it is missed: `rc6_tau20us` (RC^6,
  tau = 20 us, a step of 30000 held 30,000 samples and released) errs by 3.26 LSB against
  `sosfilt` (bound 3.37 LSB), because in DC steady state every section's rounding error keeps one
  sign and the error approaches E. `test-top` runs the case, reports it as a known missed target
  (`TOP_ACCURACY_KNOWN_MISSED`) and fails once it passes. More guard bits move the range (each
  halves E), they do not remove it. With its
  fixed noise seed the `tone_butterworth_20k` case errs by 1.37 LSB at the former 12 guard bits
  (the reference model's arithmetic at that width), so of the three near-DC cases only
  `rc6_tau5us` (6.00 LSB at 12) and `butterworth_50k_dc` (3.00 LSB) would have failed the old
  width.
- The port delays (every block's `constraint.sdc`) are one set of figures for both corners, taken
  at the fast corner, where hold is signed off: the earliest arrivals from the fast Liberty (least
  flop clock-to-Q 0.166 ns, largest flop hold requirement 0.025 ns, 0.1 ns of skew between two
  blocks' trees) and the neighbour's clock-tree latency of 0.8 ns from the shaper's own tree
  (0.80 to 0.83 ns at the fast corner). At the slow corner the shaper's tree is about 2 ns, so the
  port hold checks there are stricter than the chip on inputs and looser on outputs, and a
  receiving flop's hold requirement reaches 0.84 ns at the library's largest slews, which the
  output figure does not cover. The companion blocks' trees are smaller and untried: no companion
  layout has been run, so their port hold after the clock tree is not shown.
- A reset pulse that lies between two clock edges is checked by the top-level benches only (the
  `reset_pulse` case of every block): the formal harnesses run with one `rst_n` value per step,
  where such a pulse cannot occur. The benches give the pulse in three ways: the shaper's plays
  the model's one-cycle resets as pulses (`+reset_pulses`); the readout's and trapezoid's read a
  `rst_pulse` column of their vector files; the cfd's, pileup's and baseline's read a
  `rst_pulses` list of cycles from the case summary, and each of those three repeats the check of
  that list against the vectors and the loop that plays a pulse. The two RC^6 case files
  (`rc6_tau5us`, `rc6_tau20us`) repeat one recipe with other figures.
- The shaper's discriminator masks `flush` itself although the output stage already does: the
  second mask is invisible at the top level (a mutant there would be equivalent).
- The gate-level Verilator run replaces the kit's two flop cells with behavioural models: with
  the kit's own models Verilator 5.052 moved a flop chain two places in one clock (Icarus runs
  the kit's models as they are). Gate-level runs exist for the shaper only.
- The mutant table is tied to the current RTL line numbers. The companion blocks have no mutant
  table yet: `make mutants` reports them as not run (`MUTANTS_PENDING` in
  `tests/mutants/mutants.mk`).
- No layout of the companion blocks: readout, trapezoid, cfd, pileup and baseline have been
  synthesized only (`make synth-<b>`); their floorplans are sized from the synthesized area and
  untried.
- The SRAM macro is timed with the kit's SS and FF Liberty, which are at 1.8 V and 25 C, not at
  the standard cells' corners (ss_100C_1v60, ff_n40C_1v95): the nearest the kit has. The kit's
  LEF of the macro names its layers `m1` .. `m4`; the flow reads a copy with the platform's layer
  names (`flow/sram_prepare.sh`).
- The macro is simulated by the project's own model (`tests/common`), written from its
  documented behaviour; the kit's Verilog model is not run, and there is no gate-level run with
  macros.
- Readout: the write-pointer proof is complete at rings of 8 and 16 samples only; at the
  specification's reduced ring of 64 it gave no answer in 15 minutes. Nothing is proved at the
  default sizes, where the ring is macro tiles. The window rules beyond the accept rule (end,
  retrigger, MAX_EVENT cut, flags) are checked by simulation, not proved.
- Readout: flop-bit toggle coverage is 94.8 % (1215/1281, `make coverage`), with the long
  default-set case `long_stream` (2^16 clocks); the bits it leaves are the descriptor FIFO
  entries' stamp bit 15, length bits 9 and 10, trigger-count bit 7 and short flag in some
  entries, and events_stored bits 8 to 13 and events_dropped bits 10 to 15. Bit 15 of the time
  base and of the stamps moves once each way in a run of 2^16 clocks; where it is counted, the
  second rise and fall is the random start state and the first reset.
- Readout and cfd: the upper bits of the 48-bit time base and of the stamps copied from it
  never move in simulation (the time base has no preload and 2^32 clocks are out of reach), so
  the stamp's high word is 0 in every vector; bits 16 to 47 of those registers are excluded from
  toggle coverage with that reason.
- Trapezoid: the architecture's note that M = 0 suits step inputs does not hold for this
  recursion. With M = 0 an impulse gives the trapezoid and a step gives its running sum (an
  S-shaped rise to A k l); a step wants M towards infinity. The specification says so, the
  `step_m0` case checks that exact response, and the block has no step mode.
- Trapezoid: the flat top is flat to 1 LSB only under the conditions the specification states
  (M rounded to 8 fraction bits leaves an error of about A 2^-9 / max(k, M + 1)); the top bench
  measures flat-top span and tail, not the deviation from the pulse amplitude, which only the
  model reports.
- The companion blocks' top benches share their text helpers and summary-file reader
  (`tests/common/tb_text_pkg.sv`), their vector-file reader, cycle timing and plusarg helpers
  (`tests/common/tb_vector_pkg.sv`) and their clock, power-on reset pulse and cycle watchdog
  (`tests/common/tb_bench_clock.sv`), but still repeat one another's shapes over their own pin
  lists: the pin struct with the field widths and the unpacking handed to the shared reader, the
  interface, driver, monitor and scoreboard, the block instantiation and the per-cycle play loop;
  the readers of the other per-case files (`.ref`, `.trig`) each keep their own open, comment and
  parameter-line handling. The readout's and the baseline's formal harnesses repeat the block's
  instantiation from harness to harness (the pileup's two proofs share one harness), and the
  companion models' vector generators (`tests/<b>/model/gen_vectors.py`) repeat their small
  file-writing helpers (hex fields, header, summary line).
- CFD: the walk target is measured on noiseless pulses only; at the reduced parameter set the
  walk is printed, not checked. `time_gap` (in_valid low between the two interpolated samples) is
  an output the specification adds.
- Pileup: the proofs run at WINDOW_MAX 15 (the reduced set) and 5 with lemmas that read about
  twenty internal registers by name, and at 3 on the pins alone; the default set (1,023-clock
  windows, 32-bit counters) is run by the benches, not proved. `config_error` and the clamp are
  proved only through their effect on decisions; the counters' saturation cover points are
  reached at the reduced set (COUNT_W 6) only.
- Pileup: the accepted fraction of the random trigger trains is printed beside the model's and
  beside (1 - p)^(PRE + POST); the trains carry a light random veto and run a few thousand
  clocks, so the measured fraction sits up to 0.024 from that formula. No target applies to it.
- Baseline: the drift cases' largest deviation of the baseline from the injected one at the
  defaults (33.4 LSB for the ramp, 182.1 for the sine) comes from the baseline held through each
  pulse's hold (80 to 110 clocks) while the injected drift moves 0.3 to 1.5 LSB a clock; the
  figure equals the model's and no target applies to it. In those cases the drift during a hold
  stays within T, so the shut limit never acts in them. A slower drift case is not written.
- Baseline: until the shut limit runs out after a baseline step (SHUT_LIMIT counted samples, 164 us
  at the defaults with a sample every clock), the outputs are restored against the old estimate with
  `restored_ok` high: the block cannot tell a moved baseline from a pulse before then. Triggers
  closer than H + 2 clocks, which leave no sample between their holds, keep the window shut, and the
  count paused, for as long as they come. Samples of a pulse that stay beyond T outside its
  trigger's hold (a pulse without a trigger, or a pile-up burst whose tails outlast the holds) count
  too, so a burst longer than SHUT_LIMIT such samples with no admission restarts the window inside
  it, which then fills with the burst's samples until a second restart; SHUT_LIMIT is a parameter
  (default 4,096), not a setting pin. Only an admission clears the count, so with H = 0 a contrived
  stream that self-gates but has an admissible sample at the old estimate now and then keeps the
  estimate there. Apart from `baseline_valid` and `restored_ok` going low, nothing on the pins tells
  the host that a restart happened (no flag or counter).
- Baseline: the reduced-set `shut_drift` has 313 output samples after its bound (at 8 bits a drift
  that moves more than T in a 15-clock hold leaves the sample range within about 400 clocks); the
  default-set one has 3,413.
- Baseline: the proofs run with the window as a flop array at 2 to 16 samples (the slow task at
  16); none reads the macro model, and the window at its default 1,024 samples is checked by the
  benches (`test-baseline-window`, `test-baseline-top`). The shut limit is proved on the gate alone
  (`shut_bound`, SHUT_LIMIT 2 to 32; the default 4,096 by the benches), assuming the window's side
  of a restart (not full until the next sample), which `running_sum` and `restored_ok` prove of the
  window and the block; `restored_ok` reads the gate's restart by name. The self-gating comparison
  itself and the settings' clamps are checked by benches and checkers, not proved. Flop-bit
  toggles at the defaults are 981 of 982: the shut counter's bit 11 rises and falls once in each
  of the shut cases (one restart each at SHUT_LIMIT 4,096), and `make coverage` counts a bit only
  after two rises and two falls in one run.
