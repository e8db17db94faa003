# Synthesis and layout of opah_readout

The readout buffer's settings for the project's flow (`flow/README.md`): `config.mk` and
`constraint.sdc` (the shaper's kind: 40 ns clock, a fifth of the period as input and output delay
on every port, `rst_n` a false path into the reset synchronizer only). `make synth-readout` and `make pnr-readout` run them in
`build/flow/readout/`.

## The macros

At the default parameters the sample ring is 1,024 words of 32 bits, four tiles of the kit's
`sram_1rw1r_32_256_8_sky130` (`opah_ram_sky130_tiles`), taken into the flow as `flow/README.md`
("SRAM macros") describes. Floorplan: 1,100 x 1,100 um die.

## Figures

After synthesis (`make synth-readout`, 2026-12-19; ideal clock, no wire parasitics, flop D and
enable pins and the outputs only, as for the shaper):

| figure | value |
|---|---|
| cells | 7,086 logic cells and 4 macros |
| design area | 765,941 um^2 (the four macros included) |
| worst setup, slow corner | +16.86 ns, 7 cell levels: macro read data (launched at the falling edge, 20 ns) through the tile's read-data select and the sequencer's alignment mux into `out_data[28]` |
| worst setup, fast corner | +18.55 ns, the same path |
| worst hold | +0.678 ns slow, +0.204 ns fast (the reset synchronizer, before clock tree and hold repair) |

The macro gives its read data after the falling edge, so the read-data paths have half a period;
they are the worst paths and keep more than 16 ns. Layout (`make pnr-readout`) has not been run.
