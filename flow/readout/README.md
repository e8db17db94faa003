# Synthesis and layout of opah_readout

The readout buffer's settings for the project's flow (`flow/README.md`): `config.mk` and
`constraint.sdc` (the shaper's kind, below). `make synth-readout` and `make pnr-readout` run them
in `build/flow/readout/`.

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

At the default parameters the sample ring is 1,024 words of 32 bits, four tiles of the kit's
`sram_1rw1r_32_256_8_sky130` (`opah_ram_sky130_tiles`), taken into the flow as `flow/README.md`
("SRAM macros") describes. Floorplan: 1,100 x 1,100 um die.

## Figures

After synthesis (`make synth-readout`, 2026-12-19, with the `-max` and `-min` port delays above on
`clk_neighbour`, 0.8 ns ideal latency on `clk`; ideal clock, no wire parasitics, flop D and enable
pins and the outputs only, as for the shaper; verdict: pass):

| figure | value |
|---|---|
| cells | 7,086 logic cells and 4 macros |
| design area | 765,941 um^2 (the four macros included) |
| worst setup, slow corner | +16.86 ns, arrival 23.24 ns, 7 cell levels: macro read data (tile `g_row[3]`, launched at the falling edge, 20 ns, plus 0.8 ns) through the tile's read-data select and the sequencer's alignment mux into `u_sequencer.out_data[28]` |
| worst setup, fast corner | +18.55 ns, arrival 21.78 ns, 7 cell levels: the same kind of path, tile `g_row[0]` into `out_data[27]` |
| worst hold, slow corner | +0.158 ns, arrival 0.876 ns, 0 cell levels: the `status_clear` pin (0.066 ns earliest arrival) straight into `u_input_stage.input_status_clear_s1` |
| worst hold, fast corner | +0.090 ns, arrival 0.871 ns, the same path |

The macro gives its read data after the falling edge, so the read-data paths have half a period;
they are the worst paths and keep more than 16 ns.

Arrival times count from the clock's source edge and include the 0.8 ns latency (`clk`'s ideal
latency for a path launched by a flop or macro, `clk_neighbour`'s source latency for one from an
input port); the required times carry the same 0.8 ns, so it cancels in every slack.

The hold figures are before placement, with an ideal clock: the worst is an input pin that enters a
flop with no logic in front, 0.066 ns after the neighbour's clock edge, against a capturing clock
of the same 0.8 ns latency. When the flow builds the block's own tree, its insertion delay at each
flop replaces the 0.8 ns, so these margins move by the difference, and the hold repair after
clock-tree synthesis pads any path below `HOLD_SLACK_MARGIN` (0.15 ns); no layout of the block has
been run (`make pnr-readout`), so no hold figure after the clock tree exists for it.
