# Synthesis and layout of opah_cfd

The constant-fraction discriminator's settings for the project's flow (`flow/README.md`):
`config.mk` (sources from `rtl/opah_cfd.f` and the floorplan; the front end, corners and hold
margin from `flow/common.mk`), `constraint.sdc` (the shaper's kind, below) and `report_paths.tcl`
(the s2 decision path and the divider's stages, reported on their own). `make synth-cfd` and
`make pnr-cfd` run them in `build/flow/cfd/`. The block has no memory macro: the delay register,
the divider stages and the event line are flops.

## Settings and why

- From `flow/common.mk`, as for every block: setup and hold at `slow` (ss, 100 C, 1.60 V) and
  `fast` (ff, -40 C, 1.95 V); `SYNTH_ARGS = -noabc`, without which the generic ABC pass turns the
  adders into ripple chains before the flow's adder mapping sees them; `HOLD_SLACK_MARGIN = 0.15`.
- From `flow/flow.mk`, as for every block: the kit's nominal OpenRCX rules, on the flow's command
  line, since the platform's configuration would override them in a block's settings.
- `constraint.sdc`: a 40 ns clock with 0.4 ns setup uncertainty for the board source's jitter, and
  delays on every port but `clk` and `rst_n`, each with its reason in the file:
  - the port delays are referenced to the virtual clock `clk_neighbour`, whose 0.8 ns source
    latency (`clk_tree_latency`) stands for the neighbouring block's clock tree, balanced with
    this block's by the chip's clock plan (the shaper's layout measured 0.80 to 0.83 ns from the
    `clk` pin to its flops at the fast corner, `make pnr-shaper`); `clk` carries the same 0.8 ns
    as its ideal latency until the flow builds and propagates the block's own tree, whose delays
    then replace it; the 0.4 ns setup uncertainty is set on both clocks;
  - latest arrival (`-max`): a fifth of the period, 8 ns, on every input and output, the
    neighbouring block's clock-to-Q, buffering and chip-level wire;
  - earliest arrival (`-min`), from the kit's ff_n40C_1v95 Liberty, after the neighbour's clock
    edge: inputs 0.066 ns (the least clock-to-Q of the library's flops, 0.166 ns of `dfxtp_1`, with
    no wire, less 0.1 ns that the two blocks' clock trees may differ by at their leaves); outputs
    -0.125 ns (held 0.125 ns after the edge: the largest hold requirement of the library's flops,
    0.025 ns of `dfrtp_4`, plus the same 0.1 ns);
  - `rst_n` a false path: it reaches only the reset synchronizer's asynchronous clears.
- Flat synthesis (the flow's default): the block is small, and a carry-save tree kept as a module
  of its own cannot absorb the constant bits of its rows (the shaper's finding,
  `flow/shaper/README.md`; not measured for this block).
- Floorplan: 500 x 500 um die, core 10 um inside: about 45 % utilization of the synthesized cell
  area.

## Figures

Targets: the requirements' 25 MHz clock (40 ns) with no negative setup or hold slack at either
corner.

After synthesis (`make synth-cfd`, 2026-12-19, with the `-max` and `-min` port delays above on
`clk_neighbour`, 0.8 ns ideal latency on `clk`; ideal clock, no wire parasitics, flop D and enable
pins and the outputs only, as for the shaper; verdict: pass):

| figure | value |
|---|---|
| cells | 9,212 logic cells, of which 2,029 flops |
| design area | 104,007 um^2 (flops 50,779 um^2) |
| worst setup, slow corner | +22.42 ns, arrival 17.79 ns, 29 cell levels: the s2 sample (`u_input_stage.input_data_s2[6]`) through the polarity negation, the Booth select, four full-adder levels of the carry-save tree, the c(n) adder and the crossing test into the window count (`u_arming.arming_count_q[3]`) |
| divider stage, slow corner | +31.56 ns, arrival 8.54 ns, 16 cell levels: `u_divider.g_stage[6]` remainder sign to `g_stage[7]` remainder, one 26-bit add or subtract |
| worst setup, fast corner | +30.88 ns, arrival 9.49 ns, 7 cell levels: the `flush` pin (8 ns latest arrival after the neighbour's edge at 0.8 ns) to the s1 stamp's enable (`u_input_stage.input_stamp_s1[25]`); the s2 decision path has +34.71 ns there, the divider stage +37.15 ns |
| worst hold, slow corner | +0.158 ns, arrival 0.876 ns, 0 cell levels: the `status_clear` pin (0.066 ns earliest arrival) straight into `u_input_stage.input_clear_s1` |
| worst hold, fast corner | +0.090 ns, arrival 0.871 ns, the same path |

The recovery check of the unbuffered reset net is not part of these figures; it is timed after
the clock tree and the reset buffering, in `make pnr-cfd`.

Arrival times count from the clock's source edge and include the 0.8 ns latency (`clk`'s ideal
latency for a path launched by a flop or macro, `clk_neighbour`'s source latency for one from an
input port); the required times carry the same 0.8 ns, so it cancels in every slack.

The hold figures are before placement, with an ideal clock: the worst is an input pin that enters a
flop with no logic in front, 0.066 ns after the neighbour's clock edge, against a capturing clock
of the same 0.8 ns latency. When the flow builds the block's own tree, its insertion delay at each
flop replaces the 0.8 ns, so these margins move by the difference, and the hold repair after
clock-tree synthesis pads any path below `HOLD_SLACK_MARGIN` (0.15 ns); no layout of the block has
been run (`make pnr-cfd`), so no hold figure after the clock tree exists for it.
