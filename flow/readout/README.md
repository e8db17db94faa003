# Synthesis and layout of opah_readout

The readout buffer's settings for the project's flow (`flow/README.md`): `config.mk` and
`constraint.sdc` (the shaper's kind, below). `make synth-readout` and `make pnr-readout` run them
in `build/flow/readout/`.

## Constraints

`constraint.sdc`: a 40 ns clock with 0.4 ns setup uncertainty for the board source's jitter, and
delays on every port but `clk` and `rst_n`, each with its reason in the file:

- latest arrival (`-max`): a fifth of the period, 8 ns, on every input and output, the
  neighbouring block's clock-to-Q, buffering and chip-level wire;
- earliest arrival (`-min`), from the kit's ff_n40C_1v95 Liberty: inputs 0.066 ns (the least
  clock-to-Q of the library's flops, 0.166 ns of `dfxtp_1`, with no wire, less 0.1 ns that the two
  blocks' clock trees may differ by at their leaves); outputs -0.125 ns (held 0.125 ns after the
  edge: the largest hold requirement of the library's flops, 0.025 ns of `dfrtp_4`, plus the
  same 0.1 ns);
- `rst_n` a false path: it reaches only the reset synchronizer's asynchronous clears.

## The macros

At the default parameters the sample ring is 1,024 words of 32 bits, four tiles of the kit's
`sram_1rw1r_32_256_8_sky130` (`opah_ram_sky130_tiles`), taken into the flow as `flow/README.md`
("SRAM macros") describes. Floorplan: 1,100 x 1,100 um die.

## Figures

After synthesis (`make synth-readout`, 2026-12-19, with the `-max` and `-min` port delays above;
ideal clock, no wire parasitics, flop D and enable pins and the outputs only, as for the shaper;
verdict: pass):

| figure | value |
|---|---|
| cells | 7,086 logic cells and 4 macros |
| design area | 765,941 um^2 (the four macros included) |
| worst setup, slow corner | +16.86 ns, arrival 22.44 ns, 7 cell levels: macro read data (tile `g_row[3]`, launched at the falling edge, 20 ns) through the tile's read-data select and the sequencer's alignment mux into `u_sequencer.out_data[28]` |
| worst setup, fast corner | +18.55 ns, arrival 20.98 ns, 7 cell levels: the same kind of path, tile `g_row[0]` into `out_data[27]` |
| worst hold, slow corner | +0.158 ns, arrival 0.076 ns, 0 cell levels: the `status_clear` pin (0.066 ns earliest arrival) straight into `u_input_stage.input_status_clear_s1` |
| worst hold, fast corner | +0.090 ns, arrival 0.071 ns, the same path |

The macro gives its read data after the falling edge, so the read-data paths have half a period;
they are the worst paths and keep more than 16 ns.

The hold figures are before placement, with an ideal clock: the worst is an input pin that enters a
flop with no logic in front, at the 0.066 ns earliest arrival. Once the clock tree is built, its
insertion delay at the capturing flop comes off these input-to-flop margins, so they are expected
to go negative until the flow's hold repair after clock-tree synthesis pads them (to
`HOLD_SLACK_MARGIN`, 0.15 ns); that is a layout figure, and layout (`make pnr-readout`) has not
been run.
