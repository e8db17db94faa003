# Synthesis and layout of opah_baseline

The baseline restorer's settings for the project's flow (`flow/README.md`): `config.mk`,
`constraint.sdc` (the shaper's kind, below) and `report_paths.tcl`. `make synth-baseline` and
`make pnr-baseline` run them in `build/flow/baseline/`.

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

At the default parameters the averaging window is a ring of 1,024 samples of 16 bits, two
samples a 32-bit word: 512 x 32 = 16,384 bits, above the RAM wrapper's 4,096-bit limit, so it is
two tiles of the kit's `sram_1rw1r_32_256_8_sky130` (`opah_ram_sky130_tiles`, one column of two
rows, every bit of each word used). The flow takes the macro's views from the kit, as for the
readout buffer (`flow/README.md`, "SRAM macros"). The macro is timed at its own SS and FF
Liberty, which are at 1.8 V and 25 C, not at the standard cells' ss_100C_1v60 and ff_n40C_1v95.

Floorplan: 900 x 900 um die, 20 um halo around each macro, macro placement by the flow. Sized
from the synthesized area below (about 47,000 um^2 of cells beside 335,000 um^2 of macros); no
layout has been run with it.

## Paths reported on their own

`report_paths.tcl` adds, at the slow corner, the worst path into each group of registers: the
window's read register (the macro's read data, launched at the falling edge), the running sum
and the baseline (the block's only loop: the leaving-sample select, S + x - x', and for b the
shift by A - N), the gate's hold counter and the decision slot (the self-gating comparison of the
s1 sample with b), and the restore stage's output registers (x 2^A + 2^(A-1) - b and the clamp).
Synthesis names the sum and baseline registers after the window's output ports
(`window_all_sum`, `window_all_baseline`).

## Figures

After synthesis (`make synth-baseline`, 2026-12-20, with the `-max` and `-min` port delays above on
`clk_neighbour`, 0.8 ns ideal latency on `clk`; ideal clock, no wire parasitics, flop D and enable
pins and the outputs only, as for the other blocks; verdict: pass):

| figure | value |
|---|---|
| cells | 4,492 standard cells (949 flops, 608 of them the admission line and its decision slot, 22 the gate's trigger-hold and shut counters) and 2 macros; the report counts 4,494 instances |
| design area | 384,434 um^2 (the two macros, 335,392 um^2, included) |
| worst setup, slow corner | +18.36 ns, arrival 21.72 ns, 2 cell levels: the macro's read data (launched at the falling edge, 20 ns, plus 0.8 ns) through the tile's read-data select into `u_window.window_rd_word_q` |
| worst setup, fast corner | +18.99 ns, arrival 21.33 ns, the same path |
| worst hold, slow corner | +0.158 ns, arrival 0.876 ns, 0 cell levels: the `status_clear` pin (0.066 ns earliest arrival) straight into `u_input_stage.input_status_clear_s1` |
| worst hold, fast corner | +0.090 ns, arrival 0.871 ns, the same path |

The worst path into each group at the slow corner (`report_paths.tcl`):

| registers | slack | arrival | cell levels |
|---|---|---|---|
| window read register, `window_rd_word_q` | +18.36 ns | 21.72 ns (launched at the falling edge, 20 ns, plus 0.8 ns) | 2 |
| running sum, `window_all_sum` | +29.20 ns | 10.91 ns | 19 |
| baseline, `window_all_baseline` | +27.63 ns | 12.48 ns | 21 |
| gate hold counter, `gate_hold_q` | +31.08 ns | 8.99 ns | 20 |
| decision slot, `guard_s2_*` | +31.19 ns | 9.06 ns | 20 |
| restore output registers, `out_*` | +33.69 ns | 6.40 ns | 10 |

The macro's read data is registered before any arithmetic, so the half period after the falling
edge carries only the tile's read select; every other path keeps more than 27 ns of the 40 ns
period.

Arrival times count from the clock's source edge and include the 0.8 ns latency (`clk`'s ideal
latency for a path launched by a flop or macro, `clk_neighbour`'s source latency for one from an
input port); the required times carry the same 0.8 ns, so it cancels in every slack.

The hold figures are before placement, with an ideal clock: the worst is an input pin that enters a
flop with no logic in front, 0.066 ns after the neighbour's clock edge, against a capturing clock
of the same 0.8 ns latency. When the flow builds the block's own tree, its insertion delay at each
flop replaces the 0.8 ns, so these margins move by the difference, and the hold repair after
clock-tree synthesis pads any path below `HOLD_SLACK_MARGIN` (0.15 ns); no layout of the block has
been run (`make pnr-baseline`), so no hold figure after the clock tree exists for it.
