# Synthesis and layout of opah_shaper

The shaper's settings for the project's flow (`flow/README.md`): `config.mk` (sources from
`rtl/opah_shaper.f`, slang front end, corners, floorplan), `constraint.sdc` (the clock, the port
delays and the one exception, each with its reason) and `report_paths.tcl` (the closing path of
every section, reported on its own). `make synth-shaper` and `make pnr-shaper` run them in
`build/flow/shaper/`; `make gatelevel` simulates the shaper's synthesized netlist
(`flow/gatelevel.mk`, benches in `tests/shaper/gate`).

## Settings and why

- Corners: setup and hold at `slow` (ss, 100 C, 1.60 V) and `fast` (ff, -40 C, 1.95 V), from the
  kit's Liberty files. Yosys maps against the platform's typical library; timing repair and every
  figure below use the two corners.
- `SYNTH_ARGS = -noabc`: without it the generic ABC pass turns the adders into ripple chains before
  the flow's adder mapping (Kogge-Stone carry look-ahead) sees them.
- Hierarchical synthesis with a keep size of 60,000 NAND2 equivalents, which no unit reaches, so
  the netlist is flat. At a keep size of 10,000 the sections' carry-save trees stayed modules of
  their own, could not absorb the constant bits of their rows (7,329 tie cells after floorplan)
  and the block came to 49,188 cells and 481,284 um^2, against 44,776 cells and 368,167 um^2 flat
  (`make synth`, both on the same 12-guard-bit sources but for the coefficient loader).
- `HOLD_SLACK_MARGIN = 0.15`: hold is over-fixed by 0.15 ns so the fast corner stays positive
  after routing, where extracted wires differ from the repair's estimates.
- Extraction: OpenRCX with the kit's nominal rules for sky130A, put on the flow's command line by
  `flow/flow.mk` (the platform's configuration, read after `config.mk`, would set its own file,
  which is another library's); the final report reads the rules file from the extraction log.
- Floorplan: 1,180 x 1,180 um die, core 10 um inside (1,160 x 1,160 um): 31 % cell utilization
  after the floorplan's buffering, 35 % in the finished block. One empty site is padded on each
  side of every cell in global and detailed placement (`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`,
  `CELL_PAD_IN_SITES_DETAIL_PLACEMENT` = 1), `PLACE_DENSITY` 0.50, a little above the padded
  utilization, so the cells spread evenly. Why: the first two layout runs of the 12-guard-bit
  block, with a 950 x 950 um die (43 % utilization), no padding and `PLACE_DENSITY` 0.55, left
  detailed routing with 67,892 violations after its first iteration, two thirds of them met1
  shorts where the compressor trees' pins crowd the lowest layer (below). With 17 guard bits the
  synthesized area grew by 13 % (368,167 to 416,526 um^2), and the core side by 7 % with it
  (1,080 um in the 12-bit release).
- Global-route capacity (`fastroute.tcl`, read through `FASTROUTE_TCL`): 40 % off met1 and 30 %
  off met2 (the platform takes 20 % off every layer), so the global route leaves the pin-access
  layers room and puts more signal wire on met3 to met5.
- Constraints: 40 ns clock; 0.4 ns setup uncertainty for the source's jitter; on every port but
  `clk` and `rst_n` a latest arrival (`-max`) of a fifth of the period, the neighbouring block's
  clock-to-Q and chip-level wire, and an earliest arrival (`-min`) from the kit's fast-corner
  Liberty: 0.066 ns on inputs (the library's least flop clock-to-Q, 0.166 ns, less 0.1 ns of skew
  between two blocks' clock trees) and -0.125 ns on outputs (held 0.125 ns after the edge: the
  largest flop hold requirement, 0.025 ns, plus the same skew), both counted from the virtual clock
  `clk_neighbour`, whose 0.8 ns source latency stands for the neighbouring block's clock tree at
  the fast corner (`clk` carries 0.8 ns as ideal latency until its own tree is built); `rst_n` is
  a false path because it
  reaches only the two-flop reset synchronizer's asynchronous clears (assertion is untimed,
  release is resynchronized there); the synchronizer's output, which clears every other flop, is
  timed as recovery and removal from its flop.

## Figures

Targets: the requirements' 25 MHz clock (40 ns) with no negative setup or hold slack at either
corner, every net routed and no router DRC violation.

After synthesis (`make synth-shaper`, 2026-12-19, the netlist of the layout run below; ideal
clock, no wire parasitics, flop D and enable pins and the outputs only, since the reset net is
still unbuffered before placement). Reported under the port delays as they were before the
neighbour's clock latency came in; under the present constraints both clocks carry the same
0.8 ns before placement, so every slack is the same and every arrival 0.8 ns later (as the
companion blocks' synthesis showed):

| figure | value |
|---|---|
| cells | 52,071 |
| cell area | 416,526 um^2 |
| worst setup path, slow corner | slack +17.12 ns, arrival 22.17 ns, 34 cell levels: swap marker in slot s1 (`u_input_stage.loader_section_swap_s1`) through section 0's pre-term operand select, Booth rows, tree and adder into its P register (`state_pre_term_q[46]`) |
| closing path, section 0, slow corner | slack +20.43 ns, arrival 18.87 ns, 30 cell levels: active a1 bit (`active_coef_q[127]`) to `state_y1_q[20]` |
| closing path, section 1, slow corner | slack +21.20 ns, arrival 18.26 ns, 29 cell levels: `active_coef_q[115]` to `state_y1_q[19]` |
| closing path, section 2, slow corner | slack +19.83 ns, arrival 19.48 ns, 30 cell levels: `active_coef_q[115]` to `state_y1_q[10]` |
| worst setup, fast corner | slack +30.36 ns (`coef_load` to the coefficient-error flag) |
| worst hold, both corners | slack +0.158 ns slow, +0.090 ns fast: `trig_hysteresis[0]` (0.066 ns earliest arrival) straight into its register, before the clock tree and hold repair |

The recovery check of the unbuffered reset net is not part of these figures; it is timed after the
clock tree and the reset buffering, in `make pnr-shaper`.

After layout (`make pnr-shaper`, 2026-12-19, on a copy of the tree in a folder of its own, the
RTL and flow settings as committed with this file, 8 cores shared with a CI run and other builds;
96 minutes from synthesis to the final report, most of it detailed routing; the synthesized
netlist is byte for byte the one above). `flow/report.tcl`'s final-stage branch on the routed,
filled block with propagated clock and parasitics extracted by OpenRCX with the kit's nominal
rules (`rules.openrcx.sky130A.nom.calibre`, the file the extraction log names):

| figure | value |
|---|---|
| routing | every net routed; detailed-route DRC violations 0 (38,091 after the first iteration, 22,164 after the second, then down to 0; antenna repair of 7 net violations and the route repaired clean again); antenna check 0 net and 0 pin violations |
| hold repair | after clock-tree synthesis, 52 endpoints short of the 0.15 ns hold margin, worst -0.832 ns, all input ports into a register with no logic in front (the discriminator's setting registers, the ADC sample register); 52 hold buffers inserted; none needed after global route |
| cells | 53,300 logic cells (177,971 tap, fill, decap and diode cells besides); design area 464,687 um^2, 35 % of the core |
| worst setup, slow corner | slack +6.42 ns, arrival 34.84 ns, 35 cell levels: the swap marker leaving section 0 (`section_out_swap_s1`) through section 1's pre-term coefficient select, Booth rows, tree and adder into `state_pre_term_q[46]` |
| closing path, section 0, slow corner | slack +11.76 ns, arrival 29.68 ns, 30 cell levels |
| closing path, section 1, slow corner | slack +12.44 ns, arrival 28.73 ns, 30 cell levels |
| closing path, section 2, slow corner | slack +11.69 ns, arrival 29.30 ns, 29 cell levels |
| worst hold, slow corner | slack +0.194 ns, 3 cell levels: `coef_load` into `u_coef_loader.frame_bad_q` |
| worst setup, fast corner | slack +29.16 ns (`coef_load` to the s1 swap marker) |
| worst hold, fast corner | slack +0.224 ns (the reset synchronizer's two flops) |
| global route (`5_1_grt.log`) | met1 69 % and met2 71 % of their (lowered) resource, met3 52 %, met4 43 %, met5 34 %; no overflow |

So the release checks pass: every net routed, no router DRC violation, no negative setup or hold
slack at either corner after extraction with the kit's nominal rules, at 40 ns with the `-max` and
`-min` delays on every port, counted from `clk_neighbour`, and the one exception.

An earlier layout of the same RTL and floorplan on the same day, with the `-min` delays counted
from `clk` at its ideal edge (no neighbour latency), also passed: setup +6.78 ns slow, hold
+0.155 ns fast, 163 hold buffers, every net routed, 0 DRC violations; timed again with the present
constraints it gave setup +6.78 ns slow and hold +0.225 ns fast. Counted from the ideal edge, an
output's hold check kept this block's whole clock-tree delay (about 0.8 ns) as margin, and the
inputs' checks were that much too strict, which the 163 buffers padded.

The 12-guard-bit release (2026-12-19, 1,100 x 1,100 um die) had +9.54 ns setup at the slow corner
and +0.214 ns hold at the fast corner, with 8 ns as the earliest port arrival and the platform's
extraction rules file in use (not the kit's, although its figures said so). Its earlier runs, on
the first floorplan (950 x 950 um die, `PLACE_DENSITY` 0.55, no padding, the platform's route
capacities), were stopped in detailed routing: 2026-12-18 after two iterations (67,892 and then
56,153 violations: 43,757 met1 shorts, 7,396 met2 shorts, 7,257 met1 and 2,581 met2 spacing after
the first), 2026-12-19 at the start of the second.

## Gate-level

```
make gatelevel    # after make synth; GATE_NETLIST=<file> names another netlist
```

`flow/gatelevel.mk` simulates the synthesized netlist (`build/flow/shaper/results/sky130hd/opah_shaper/base/1_2_yosys.v`)
on the kit's functional cell models from `$(PDK_ROOT)` (`-DFUNCTIONAL`), at the default parameters,
the only ones synthesized. It fails when the netlist is missing, older than the RTL, its file list
or `config.mk`, or when the cell models are not found.

- Icarus, `tests/shaper/gate/tb_gate_reset.sv`, unit clock-to-Q delay in the flops: every input and
  `rst_n` unknown for 4 cycles, and every control output required unknown then, so the start is
  really from X; `rst_n` asserted mid-cycle with the inputs still unknown, and every output 0 in
  that cycle and the next; then the first 700 cycles of the `swap_toggle` vectors (their own reset
  and release, a frame shifted in, the swap committed at cycle 452 and filtered output after it),
  every output compared every cycle, and `out_valid`, `trig_pulse`, `coef_busy`, `coef_error`,
  `coef_sdo`, `sat_sticky`, `out_ovr`, `out_sat` and `out_data` required known in every cycle from
  the reset on. `GATE_CYCLES=0` plays the whole case.
- Verilator: the top-level bench (`tests/shaper/top`) on all its default-set cases, the netlist behind a stand-in
  top with the RTL's parameters and ports (`tests/shaper/gate/opah_shaper_gates_wrap.sv`). It is built
  without the checkers, which bind to RTL internals a flat netlist does not have: this run has no
  SVA and no cover counts. Its two flop cells, `dfrtp_1` and `dfstp_1`, are behavioral stand-ins
  (`tests/shaper/gate`); the combinational cells are the kit's. With the kit's table-based flops,
  Verilator 5.052 lets a flop take its neighbour's new value on the same edge (an 8-flop shift
  chain moves two places in one clock; Icarus runs the same models right), and the netlist failed
  on `coef_sdo` from the first bit shifted. The target refuses a netlist with any other
  sequential cell.

Results, 2026-12-19, on the synthesized netlist of the layout run above (`1_2_yosys.v` of that
run: 52,071 cells, 416,526 um^2, 17 guard bits), copied out of that run's folder and named by
`GATE_NETLIST`; the RTL and `config.mk` it was synthesized from are the committed ones, byte for
byte:

| run | result |
|---|---|
| Icarus, `swap_toggle`, 700 cycles | pass: outputs 0 in reset with unknown inputs; 696 cycles after the release, every control output known, every output the model's; 379 output samples |
| Verilator, `tone`, `impulse_near_circle`, `step_saturation`, `swap_toggle`, `random`, `bad_frames`, `throughput`, `coef_extremes`, `rc6_tau5us`, `butterworth_50k_dc`, `tone_butterworth_20k`, `reset_pulse` | pass: every cycle of every case compared, latency 5 to `out_valid` and `trig_pulse`, throughput 1.000 samples per clock, the 7 reset pulses inside a cycle of `reset_pulse` |

The whole `swap_toggle` in Icarus (`GATE_CYCLES=0`) was run on the 12-guard-bit netlist only
(2,476 cycles, 1,230 output samples, five commits: pass); not on this one. `make gatelevel` took
about 5 minutes on 8 cores with other jobs running, most of it the Verilator build (unoptimized
C++). Faults planted in copies of the 12-guard-bit netlist, in the build folder: `out_valid` or a
`sat_sticky` flop without reset failed the reset check; `out_data[3]` taken from bit 4's input
failed the comparison in Icarus (339 fields in 700 cycles) and in Verilator (`swap_toggle`,
`random`).
