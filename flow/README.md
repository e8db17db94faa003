# Synthesis and layout

Every block goes through the stock OpenROAD-flow-scripts (ORFS) flow on sky130hd, with its own
settings in `flow/<block>/`. Nothing from the flow or the kit is copied here: the settings name
them through `$(FLOW_HOME)` and `$(PDK_ROOT)`, and the flow runs in `build/flow/<block>/`,
outside the tracked files.

| file | what it is |
|---|---|
| `flow.mk` | `synth-<block>`, `pnr-<block>` and `synth` (every block) for the top Makefile; the flow's command line, with the extraction rules |
| `report.tcl` | cell count, slack at both corners, constraint checks, routing, DRC and extraction-rules checks; sources the block's `report_paths.tcl` if it has one |
| `gatelevel.mk` | `make gatelevel`: the shaper's synthesized netlist in Icarus and Verilator |
| `common.mk` | settings every block's `config.mk` includes: platform, slang front end, `-noabc`, the two corners, hold margin |
| `sram_macro.mk`, `sram_prepare.sh`, `sram_power.tcl` | what a block with tiles of the kit's `sram_1rw1r_32_256_8_sky130` adds: the macro's views and corners, its LEF with the platform's layer names, its supply pins (below) |
| `<block>/config.mk`, `<block>/constraint.sdc` | the block's ORFS settings and timing constraints, each setting with its reason |
| `<block>/README.md` | the block's settings explained and its figures, with the date and make target of each |

Needs `FLOW_HOME` (the ORFS `flow` folder) and `PDK_ROOT` (holding `sky130A`) in the environment.

```
make synth-<block>   # Yosys netlist, then its timing before placement
make pnr-<block>     # the whole flow to the routed, filled block, then the release checks
```

Each target ends by printing `build/flow/<block>/<stage>_report.txt`, whose last line is the
verdict, and fails unless it is `verdict: pass`. `synth` fails on negative setup or hold slack at
either corner or on a constraint problem (unclocked flop, unconstrained endpoint, combinational
loop). `pnr` also fails on an unrouted net, on any detailed-route DRC violation or on a missing
extraction or on extraction rules other than the kit's nominal ones. A report that could not be
written fails the target too.

Extraction: OpenRCX with the kit's nominal rules for sky130A
(`libs.tech/openlane/rules.openrcx.sky130A.nom.calibre` under `$(PDK_ROOT)/sky130A`). The flow
reads a block's `config.mk` before the platform's configuration, which sets `RCX_RULES`
unconditionally to the platform's own file (a link to the sky130hs library's rules), so an
assignment in `config.mk` would be overridden; `flow.mk` puts `RCX_RULES` on the flow's make
command line instead, which no makefile assignment overrides. The final report prints the rules
file the run used and fails on any other.

Port delays (every block's `constraint.sdc`): the latest arrival (`-max`) is a fifth of the period
on every input and output, the neighbouring block's share of a boundary path; the earliest
(`-min`) comes from the kit's fast-corner Liberty: 0.066 ns on inputs (the library's least flop
clock-to-Q, 0.166 ns, less 0.1 ns of clock skew between two blocks' trees) and -0.125 ns on outputs
(the largest flop hold requirement, 0.025 ns, plus the same skew). Both are counted from a
virtual clock, `clk_neighbour`, whose 0.8 ns source latency stands for the neighbouring block's
clock tree at the fast corner, which the chip's clock plan balances with this block's (the
shaper's tree: 0.80 to 0.83 ns to its flops); `clk` carries the same 0.8 ns as ideal latency until
the flow builds and propagates its own tree. Without that latency a port path's hold check would
compare this block's propagated clock against a neighbour's clock at the ideal edge: the output
checks then keep this block's whole tree delay as margin whatever the layout does.

A layout takes hours and the flow reads the sources at synthesis only; to keep editing while it
runs, start it on a copy of the tree in a folder of its own (`make -C <copy> pnr-<block>`).

## Blocks

The last synthesis of each block (`make synth-<block>`, ideal clock, before placement); the
block's README has the paths and the layout's status. Every row is from 2026-12-19 under the
present port delays: the worst hold is an input port straight into a flop (0.066 ns earliest
arrival), which the clock tree's insertion delay makes negative until the flow's hold repair after
clock-tree synthesis pads it (as the shaper's layout below shows); no companion layout has been
run.

| block | settings and figures | macros | cells | worst setup, slow / fast | worst hold, slow / fast |
|---|---|---|---|---|---|
| shaper | `flow/shaper/README.md` (`make synth-shaper`, 2026-12-19) | none | 52,071 | +17.12 ns / +30.36 ns | +0.158 ns / +0.090 ns |
| readout | `flow/readout/README.md` | 4 | 7,086 | +16.86 ns / +18.55 ns | +0.158 ns / +0.090 ns |
| trapezoid | `flow/trapezoid/README.md` | 2 | 17,975 | +11.84 ns / +17.04 ns | +0.158 ns / +0.090 ns |
| cfd | `flow/cfd/README.md` | none | 9,212 | +22.42 ns / +30.88 ns | +0.158 ns / +0.090 ns |
| pileup | `flow/pileup/README.md` (`make synth-pileup`, 2026-12-19) | none | 18,881 | +29.42 ns / +30.91 ns | +0.158 ns / +0.090 ns |
| baseline | `flow/baseline/README.md` (`make synth-baseline`, 2026-12-20) | 2 | 4,492 | +18.36 ns / +18.99 ns | +0.158 ns / +0.090 ns |

Layouts (`make pnr-<block>`): the shaper's, 2026-12-19, with 17 guard bits and the present port
delays and extraction rules: every net routed, no detailed-route DRC violation, +6.42 ns setup at
the slow corner and +0.224 ns hold at the fast corner after extraction; the hold repair after
clock-tree synthesis padded 52 input-port paths with 52 buffers (`flow/shaper/README.md`). No other block has been laid out.

## SRAM macros

A block whose RAM wrapper becomes macro tiles at its default parameters (its `<b>_MODELS` in the
Makefile holds the macro's simulation model) includes `sram_macro.mk` in its `config.mk`, and
`flow.mk` runs `sram_prepare.sh` for it before the flow starts:

- LEF: the kit's LEF of this macro names its routing layers `m1` .. `m4`, where the sky130hd
  technology LEF has `met1` .. `met4`; OpenROAD then refuses it (`ODB-0176 undefined layer (m4)`).
  `sram_prepare.sh` writes a copy into the block's work folder with the layer names changed, and
  fails if any layer is left unrenamed; nothing else in the file changes.
- Liberty: the typical file (TT, 1.8 V, 25 C) for synthesis, which blackboxes the macro; the SS
  and FF files for the slow and fast corners. Those are at 1.8 V and 25 C, not at the standard
  cells' ss_100C_1v60 and ff_n40C_1v95: the macro is timed at the nearest corners the kit has.
- Power: the macro's supply pins are `vdd` and `gnd`, which the platform's global connections do
  not match; `sram_power.tcl` (run before the platform's PDN script) ties them to VDD and VSS, and
  the platform's macro grids connect the macros' met4 pins to the met5 straps.
- Placement: a 20 um halo around each macro, placement by the flow.
