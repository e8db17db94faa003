# Synthesis and layout

Every block goes through the stock OpenROAD-flow-scripts (ORFS) flow on sky130hd, with its own
settings in `flow/<block>/`. Nothing from the flow or the kit is copied here: the settings name
them through `$(FLOW_HOME)` and `$(PDK_ROOT)`, and the flow runs in `build/flow/<block>/`,
outside the tracked files.

| file | what it is |
|---|---|
| `flow.mk` | `synth-<block>`, `pnr-<block>` and `synth` (every block) for the top Makefile |
| `report.tcl` | cell count, slack at both corners, constraint checks, routing and DRC checks; sources the block's `report_paths.tcl` if it has one |
| `gatelevel.mk` | `make gatelevel`: the shaper's synthesized netlist in Icarus and Verilator |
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
extraction. A report that could not be written fails the target too.

A layout takes hours and the flow reads the sources at synthesis only; to keep editing while it
runs, start it on a copy of the tree in a folder of its own (`make -C <copy> pnr-<block>`).
