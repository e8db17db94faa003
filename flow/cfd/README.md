# Synthesis and layout of opah_cfd

The constant-fraction discriminator's settings for the project's flow (`flow/README.md`):
`config.mk` (sources from `rtl/opah_cfd.f` and the floorplan; the front end, corners, hold margin
and extraction rules from `flow/common.mk`), `constraint.sdc` (the shaper's kind: 40 ns clock, a
fifth of the period as input and output delay on every port, `rst_n` a false path into the reset
synchronizer only) and `report_paths.tcl` (the s2 decision path and the divider's stages, reported
on their own). `make synth-cfd` and `make pnr-cfd` run them in `build/flow/cfd/`. The block has
no memory macro: the delay register, the divider stages and the event line are flops.

## Settings and why

- From `flow/common.mk`, as for every block: setup and hold at `slow` (ss, 100 C, 1.60 V) and
  `fast` (ff, -40 C, 1.95 V); `SYNTH_ARGS = -noabc`, without which the generic ABC pass turns the
  adders into ripple chains before the flow's adder mapping sees them; `HOLD_SLACK_MARGIN = 0.15`;
  the kit's nominal OpenRCX rules.
- Flat synthesis (the flow's default): the block is small, and a carry-save tree kept as a module
  of its own cannot absorb the constant bits of its rows (the shaper's finding,
  `flow/shaper/README.md`; not measured for this block).
- Floorplan: 500 x 500 um die, core 10 um inside: about 45 % utilization of the synthesized cell
  area.

## Figures

Targets: the requirements' 25 MHz clock (40 ns) with no negative setup or hold slack at either
corner.

After synthesis (`make synth-cfd`, 2026-12-19; ideal clock, no wire parasitics, flop D and enable
pins and the outputs only, as for the shaper):

| figure | value |
|---|---|
| cells | 9,212 logic cells, of which 2,029 flops |
| design area | 104,007 um^2 (flops 50,779 um^2) |
| worst setup, slow corner | +22.42 ns, arrival 16.99 ns, 29 cell levels: the s2 sample (`u_input_stage.input_data_s2[6]`) through the polarity negation, the Booth select, four full-adder levels of the carry-save tree, the c(n) adder and the crossing test into the window count (`u_arming.arming_count_q[3]`) |
| divider stage, slow corner | +31.56 ns, arrival 7.74 ns, 16 cell levels: `u_divider.g_stage[6]` remainder sign to `g_stage[7]` remainder, one 26-bit add or subtract |
| worst setup, fast corner | +30.88 ns, 7 cell levels: the `flush` pin (8 ns input delay) to the s1 stamp's enable; the s2 decision path has +34.71 ns there |
| worst hold | +0.678 ns slow, +0.204 ns fast (the reset synchronizer, before clock tree and hold repair) |

The recovery check of the unbuffered reset net is not part of these figures; it is timed after
the clock tree and the reset buffering, in `make pnr-cfd`. Layout (`make pnr-cfd`) has not been
run.
