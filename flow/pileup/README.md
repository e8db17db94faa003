# Synthesis and layout of opah_pileup

The pile-up rejector's settings for the project's flow (`flow/README.md`): `config.mk` (sources
from `rtl/opah_pileup.f` and the floorplan; the front end, corners, hold margin and extraction
rules from `flow/common.mk`), `constraint.sdc` (the shaper's kind: 40 ns clock, a fifth of the
period as input and output delay on every port, `rst_n` a false path into the reset synchronizer
only) and `report_paths.tcl` (the record line's read and the decide unit's registers, reported on
their own). `make synth-pileup` and `make pnr-pileup` run them in `build/flow/pileup/`. The block
has no memory macro: the record line, 1,024 records of 4 bits (4,096 bits), is a flop array in
`opah_ram_1r1w`, which keeps memories of at most 4,096 bits in flops.

## Settings and why

- From `flow/common.mk`, as for every block: setup and hold at `slow` (ss, 100 C, 1.60 V) and
  `fast` (ff, -40 C, 1.95 V); `SYNTH_ARGS = -noabc`; `HOLD_SLACK_MARGIN = 0.15`; the kit's
  nominal OpenRCX rules.
- Flat synthesis (the flow's default): the block is the line's flop array with its 1,024-way read
  multiplexer and a few counters; no unit gains from a kept hierarchy.
- Floorplan: 720 x 720 um die, core 10 um inside: about 44 % utilization of the synthesized cell
  area (216,341 um^2).

## Figures

Targets: the requirements' 25 MHz clock (40 ns) with no negative setup or hold slack at either
corner.

After synthesis (`make synth-pileup`, 2026-12-19; ideal clock, no wire parasitics, flop D and
enable pins and the outputs only, as for the shaper):

| figure | value |
|---|---|
| cells | 18,881 logic cells, of which 4,662 flops (4,096 of them the record line) |
| design area | 216,341 um^2 (flops about 116,000 um^2) |
| worst setup, slow corner | +29.42 ns, arrival 9.88 ns (8 ns of it the input delay), 3 cell levels: the `flush` pin to the s1 stamp's enable (`u_input_stage.input_stamp_s1[0]`) |
| line read, slow corner | +31.59 ns, arrival 7.68 ns, 14 cell levels: the write pointer through the read-address subtract and the 1,024-way read multiplexer into the read register (`u_line.u_ram.g_flops.u_flop_array.rd_data[0]`) |
| decide registers, slow corner | +32.90 ns, arrival 6.54 ns, 19 cell levels: the s2 restart flag through the age compare into the registered post flag (`u_decide.decide_post_s3`) |
| worst setup, fast corner | +30.91 ns, 3 cell levels: the same `flush` path; the line read has +37.10 ns there |
| worst hold | +0.678 ns slow, +0.204 ns fast (a slot register to the next, before clock tree and hold repair) |

The recovery check of the unbuffered reset net is not part of these figures; it is timed after
the clock tree and the reset buffering, in `make pnr-pileup`. Layout (`make pnr-pileup`) has not
been run.
