# Synthesis and layout

The block goes through the stock OpenROAD-flow-scripts (ORFS) flow on sky130hd. Nothing from the
flow or the kit is copied here: `config.mk` names them through `$(FLOW_HOME)` and `$(PDK_ROOT)`,
and the flow runs in `build/flow/`, outside the tracked files.

| file | what it is |
|---|---|
| `config.mk` | ORFS design settings: sources from `rtl/opah_shaper.f`, slang front end, corners, floorplan |
| `constraint.sdc` | the clock, the port delays and the one exception, each with its reason |
| `flow.mk` | the `synth` and `pnr` targets of the top Makefile |
| `report.tcl` | cell count, slack at both corners, the closing path of every section, routing and DRC checks |

## Running

Needs `FLOW_HOME` (the ORFS `flow` folder, with its Yosys and OpenROAD) and `PDK_ROOT` (holding
`sky130A`) in the environment.

```
make synth    # Yosys netlist, then its timing before placement
make pnr      # the whole flow to the routed, filled block, then the release checks
```

Each target ends by printing `build/flow/<stage>_report.txt`, whose last line is the verdict, and
fails unless it is `verdict: pass`. `synth` fails on negative setup or hold slack at either corner
or on a constraint problem (unclocked flop, unconstrained endpoint, combinational loop). `pnr`
also fails on an unrouted net, on any detailed-route DRC violation or on a missing extraction.
A report that could not be written fails the target too. The flow's own logs and reports are in
`build/flow/logs/` and `build/flow/reports/`.

A layout takes long and the flow re-reads the sources at synthesis only; to keep editing while it
runs, start it on a copy of the tree in a folder of its own (`make -C <copy> pnr`).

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
- Floorplan: 950 x 950 um die, core 10 um inside: 43 % utilization after the floorplan's buffering.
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

After layout (`make pnr`): not run to completion yet. No figures after placement are recorded
here; the release checks (every net routed, no DRC violation, no negative setup or hold slack at
either corner) have not been shown to pass.
