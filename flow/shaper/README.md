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
  (`make synth`, both on the same sources but for the coefficient loader).
- `HOLD_SLACK_MARGIN = 0.15`: hold is over-fixed by 0.15 ns so the fast corner stays positive
  after routing, where extracted wires differ from the repair's estimates.
- Extraction uses the kit's nominal OpenRCX rules; the platform's own rules file is another
  library's.
- Floorplan: 1,100 x 1,100 um die, core 10 um inside (1,080 x 1,080 um): 33 % cell utilization
  after the floorplan's buffering, 35 % in the finished block. One empty site is padded on each
  side of every cell in global and detailed placement (`CELL_PAD_IN_SITES_GLOBAL_PLACEMENT`,
  `CELL_PAD_IN_SITES_DETAIL_PLACEMENT` = 1), `PLACE_DENSITY` 0.50, a little above the padded
  utilization, so the cells spread evenly. Why: the first two layout runs, with a 950 x 950 um
  die (43 % utilization), no padding and `PLACE_DENSITY` 0.55, left detailed routing with
  67,892 violations after its first iteration, two thirds of them met1 shorts where the
  compressor trees' pins crowd the lowest layer (below).
- Global-route capacity (`fastroute.tcl`, read through `FASTROUTE_TCL`): 40 % off met1 and 30 %
  off met2 (the platform takes 20 % off every layer), so the global route leaves the pin-access
  layers room and puts more signal wire on met3 to met5.
- Constraints: 40 ns clock; a fifth of the period as input and as output delay on every port
  (the neighbouring block's clock-to-Q and chip-level wire); 0.4 ns setup uncertainty for the
  source's jitter; `rst_n` is a false path because it reaches only the two-flop reset synchronizer's
  asynchronous clears (assertion is untimed, release is resynchronized there); the synchronizer's
  output, which clears every other flop, is timed as recovery and removal from its flop.

## Figures

Targets: the requirements' 25 MHz clock (40 ns) with no negative setup or hold slack at either
corner, every net routed and no router DRC violation.

After synthesis (`make synth`; ideal clock, no wire parasitics, flop D and enable pins and the
outputs only, since the reset net is still unbuffered before placement):

| figure | value |
|---|---|
| cells | 44,776 |
| cell area | 368,167 um^2 |
| worst setup path, slow corner | arrival 21.29 ns, slack +18.01 ns, 30 cell levels: swap marker in slot s1 (`u_input_stage.loader_section_swap_s1`) through section 0's pre-term operand select, Booth row, nine full adders of the carry-save tree and the adder into its P register (`state_pre_term_q[44]`) |
| closing path, section 0, slow corner | arrival 18.03 ns, slack +21.27 ns, 30 cell levels: active a1 bit (`active_coef_q[34]`) to `state_y1_q[20]` |
| closing path, section 1, slow corner | arrival 18.37 ns, slack +20.93 ns, 30 cell levels: active b0 bit (`active_coef_q[109]`) to `state_y1_q[14]` |
| closing path, section 2, slow corner | arrival 19.00 ns, slack +20.30 ns, 30 cell levels: active b0 bit (`active_coef_q[109]`) to `state_y1_q[0]` |
| worst setup, fast corner | slack +30.52 ns (`coef_load` to the coefficient-error flag) |
| worst hold, both corners | slack +0.678 ns slow, +0.204 ns fast (reset synchronizer, before clock-tree and hold repair) |

The recovery check of the unbuffered reset net (one flop driving about 1,400 clears, -26 ns at the
slow corner) is not part of these figures; it is timed after the clock tree and the reset
buffering, in `make pnr`.

After layout (`make pnr-shaper`, 2026-12-19, on a copy of the tree in a folder of its own,
8 cores; 76 minutes in all, 60 of them detailed routing), with the settings above and the RTL
above. `flow/report.tcl`'s final-stage branch on the routed, filled block with propagated clock
and parasitics extracted by OpenRCX (the kit's nominal rules):

| figure | value |
|---|---|
| routing | every net routed; detailed-route DRC violations 0 (31,116 after the first iteration, 0 after the ninth; then three rounds of antenna repair, 127, 13 and 3 antenna violations, each routed clean again); antenna check 0 net and 0 pin violations |
| cells | 45,820 logic cells (152,993 tap, fill, decap and diode cells besides); design area 408,990 um^2, 35 % of the core |
| worst setup, slow corner | slack +9.54 ns, arrival 31.53 ns, 33 cell levels: the swap marker leaving section 0 (`section_out_swap_s1`) through section 1's pre-term coefficient select, Booth rows, tree and adder into `state_pre_term_q[52]` |
| closing path, section 0, slow corner | slack +15.37 ns, arrival 25.87 ns, 31 cell levels, `state_y1_q[27]` to `state_y1_q[24]` |
| closing path, section 1, slow corner | slack +14.10 ns, arrival 27.11 ns, 31 cell levels, `active_coef_q[109]` to `state_y1_q[7]` |
| closing path, section 2, slow corner | slack +10.45 ns, arrival 30.60 ns, 30 cell levels, `active_coef_q[109]` to `state_y1_q[14]` |
| worst hold, slow corner | slack +0.570 ns (reset synchronizer to an asynchronous clear, removal) |
| worst setup, fast corner | slack +30.00 ns (`sat_sticky[1]` to its output) |
| worst hold, fast corner | slack +0.214 ns (reset synchronizer to an asynchronous clear, removal) |
| global route (`5_global_route.rpt`) | met1 69 % and met2 68 % of their (lowered) resource, met3 49 %, met4 39 %, met5 24 %; no overflow |

So the release checks pass: every net routed, no router DRC violation, no negative setup slack
at the slow corner and no negative hold slack at the fast corner (nor at the other corner) after
extraction, at 40 ns with the SDC's delays on every port and its one exception.

The earlier runs, on the first floorplan (950 x 950 um die, `PLACE_DENSITY` 0.55, no padding,
the platform's route capacities), were stopped in detailed routing: 2026-12-18 after two
iterations (67,892 and then 56,153 violations: 43,757 met1 shorts, 7,396 met2 shorts, 7,257 met1
and 2,581 met2 spacing after the first), 2026-12-19 at the start of the second (one iteration
took 91 minutes on a machine shared with other builds). Their global route had the same timing
(+10.11 ns slow setup, +0.22 ns fast hold) and met1 and met2 at 67 % of the platform's resource.

## Gate-level

```
make gatelevel    # after make synth; GATE_NETLIST=<file> names another netlist
```

`flow/gatelevel.mk` simulates the synthesized netlist (`build/flow/results/sky130hd/opah_shaper/base/1_2_yosys.v`)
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
- Verilator: the top-level bench (`tests/shaper/top`) on all seven cases, the netlist behind a stand-in
  top with the RTL's parameters and ports (`tests/shaper/gate/opah_shaper_gates_wrap.sv`). It is built
  without the checkers, which bind to RTL internals a flat netlist does not have: this run has no
  SVA and no cover counts. Its two flop cells, `dfrtp_1` and `dfstp_1`, are behavioral stand-ins
  (`tests/shaper/gate`); the combinational cells are the kit's. With the kit's table-based flops,
  Verilator 5.052 lets a flop take its neighbour's new value on the same edge (an 8-flop shift
  chain moves two places in one clock; Icarus runs the same models right), and the netlist failed
  on `coef_sdo` from the first bit shifted. The target refuses a netlist with any other
  sequential cell.

Results on the netlist of the synthesis recorded above (44,776 cells, the same RTL and settings).
`make gatelevel` was run again, 2026-12-19, on the synthesized netlist of the layout run above
(`1_2_yosys.v` of that run: the same 44,776 cells and 368,167 um^2), with the same results and the
`coef_extremes` case added to the Verilator leg:

| run | result |
|---|---|
| Icarus, `swap_toggle`, 700 cycles | pass: outputs 0 in reset with unknown inputs; 696 cycles after the release, every control output known, every output the model's; 379 output samples |
| Icarus, whole `swap_toggle` (`GATE_CYCLES=0`, 3 min 35 s) | pass: 2,476 cycles, 1,230 output samples, five commits |
| Verilator, `tone`, `impulse_near_circle`, `step_saturation`, `swap_toggle`, `random`, `bad_frames`, `throughput`, `coef_extremes` | pass: every cycle of every case compared, latency 5 to `out_valid` and `trig_pulse`, throughput 1.000 samples per clock |

`make gatelevel` took 4 min 52 s on 8 cores with other jobs running, 4 minutes of it the Verilator
build (unoptimized C++; at the bench's usual `-Os` on 6 jobs it took 18 minutes), and 1 minute when
that build is up to date. Faults planted in copies of the netlist, in the build folder: `out_valid`
or a `sat_sticky` flop without reset failed the reset check; `out_data[3]` taken from bit 4's input
failed the comparison in Icarus (339 fields in 700 cycles) and in Verilator (`swap_toggle`,
`random`).
