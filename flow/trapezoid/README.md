# Synthesis and layout of opah_trapezoid

The trapezoidal filter's settings for the project's flow (`flow/README.md`): `config.mk`,
`constraint.sdc` (the shaper's kind, below) and `report_paths.tcl`. `make synth-trapezoid` and
`make pnr-trapezoid` run them in `build/flow/trapezoid/`.

## Constraints

`constraint.sdc`: a 40 ns clock with 0.4 ns setup uncertainty for the board source's jitter, and
delays on every port but `clk` and `rst_n`, each with its reason in the file:

- the port delays are referenced to the virtual clock `clk_neighbour`, whose 0.8 ns source
  latency (`clk_tree_latency`) stands for the neighbouring block's clock tree, balanced with this
  block's by the chip's clock plan (the shaper's layout measured 0.80 to 0.83 ns from the `clk`
  pin to its flops at the fast corner, `make pnr-shaper`); `clk` carries the same 0.8 ns as its
  ideal latency until the flow builds and propagates the block's own tree, whose delays then
  replace it; the 0.4 ns setup uncertainty is set on both clocks;
- latest arrival (`-max`): a fifth of the period, 8 ns, on every input and output, the
  neighbouring block's clock-to-Q, buffering and chip-level wire;
- earliest arrival (`-min`), from the kit's ff_n40C_1v95 Liberty, after the neighbour's clock edge:
  inputs 0.066 ns (the least clock-to-Q of the library's flops, 0.166 ns of `dfxtp_1`, with no wire,
  less 0.1 ns that the two blocks' clock trees may differ by at their leaves); outputs -0.125 ns
  (held 0.125 ns after the edge: the largest hold requirement of the library's flops, 0.025 ns of
  `dfrtp_4`, plus the same 0.1 ns);
- `rst_n` a false path: it reaches only the reset synchronizer's asynchronous clears.

## The macros

At the default parameters delay line 1 is 256 x 16 = 4,096 bits, exactly at the RAM wrapper's
limit, so it is a flop array; delay line 2 is 512 x 17 = 8,704 bits, two tiles of the kit's
`sram_1rw1r_32_256_8_sky130` (`opah_ram_sky130_tiles`, one column of two rows, 17 bits of each
32-bit word used). The flow takes the macro's views from the kit, as for the readout buffer
(`flow/README.md`, "SRAM macros").

Floorplan: 1,100 x 1,100 um die, 20 um halo around each macro, macro placement by the flow.
Sized from the synthesized area below (about 0.24 mm^2 of cells beside 0.34 mm^2 of macros); no
layout has been run with it.

## Paths reported on their own

`report_paths.tcl` adds, at the slow corner, the worst path into each pipeline stage's registers:
the comb's d (s1 cycle), the pole-zero multiply and the accumulator p (s2 cycle), and the
accumulator s with the two output scales (s3 cycle, the longest logic: S_q, p 2^DECAY_FRAC and
Mi d through one 3:2 row and one 50-bit carry-propagate adder, then the shift, the rounding
increment and the clamp of each scale).

## Figures

After synthesis (`make synth-trapezoid`, 2026-12-19, with the `-max` and `-min` port delays above on
`clk_neighbour`, 0.8 ns ideal latency on `clk`; ideal clock, no wire parasitics, flop D and enable
pins and the outputs only, as for the shaper and the readout buffer; verdict: pass):

| figure | value |
|---|---|
| cells | 17,975 standard cells (4,551 flops, 4,096 of them delay line 1) and 2 macros; the report counts 17,977 instances |
| design area | 572,977 um^2 (the two macros, 336,978 um^2 with their tile logic, included) |
| worst setup, slow corner | +11.84 ns, arrival 28.39 ns, 21 cell levels: line 2's macro read data (launched at the falling edge, 20 ns, plus 0.8 ns) through the tile's read-data select, the partner select and the d subtraction into `u_comb.comb_d_s2[17]` |
| worst setup, fast corner | +17.04 ns, arrival 23.32 ns, the same path |
| worst hold, slow corner | +0.158 ns, arrival 0.876 ns, 0 cell levels: the `status_clear` pin (0.066 ns earliest arrival) straight into `u_input_stage.input_status_clear_s1` |
| worst hold, fast corner | +0.090 ns, arrival 0.871 ns, the same path |

The worst path into each stage at the slow corner (`report_paths.tcl`):

| stage registers | slack | arrival | cell levels |
|---|---|---|---|
| comb, `comb_d_s2` | +11.84 ns | 28.39 ns (launched at the falling edge, 20 ns, plus 0.8 ns) | 21 |
| pole-zero multiply, `mult_md_s3` | +24.41 ns | 15.64 ns | 29 |
| accumulator p, `accum_p_q` | +32.11 ns | 7.98 ns | 18 |
| accumulator s, `accum_s_q` | +31.24 ns | 8.84 ns | 14 |
| trapezoid scale, `scale_out_data` | +25.45 ns | 14.80 ns | 28 |
| energy scale, `scale_out_data` | +25.52 ns | 14.59 ns | 28 |

The macro gives its read data after the falling edge, so line 2's partner has half a period;
it is the worst path and keeps more than 11 ns.

Arrival times count from the clock's source edge and include the 0.8 ns latency (`clk`'s ideal
latency for a path launched by a flop or macro, `clk_neighbour`'s source latency for one from an
input port); the required times carry the same 0.8 ns, so it cancels in every slack.

The hold figures are before placement, with an ideal clock: the worst is an input pin that enters a
flop with no logic in front, 0.066 ns after the neighbour's clock edge, against a capturing clock
of the same 0.8 ns latency. When the flow builds the block's own tree, its insertion delay at each
flop replaces the 0.8 ns, so these margins move by the difference, and the hold repair after
clock-tree synthesis pads any path below `HOLD_SLACK_MARGIN` (0.15 ns); no layout of the block has
been run (`make pnr-trapezoid`), so no hold figure after the clock tree exists for it.
