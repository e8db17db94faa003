# Timing constraints of opah_baseline: one clock at 25 MHz, delays on every port, one exception.
current_design opah_baseline

set clk_period 40.0
# Every port but clk and rst_n is synchronous to clk and is launched or captured by a flop of the
# neighbouring block (the channel's sample and trigger source, the static setting sources, the
# sinks of the restored stream, its baseline and the status flags). Each side of a block boundary
# gets a fifth of the period for its clock-to-Q, buffering and chip-level wire.
set io_fraction 0.2
# Allowance for the jitter of the board's 25 MHz source; skew comes from the built clock tree.
set clk_setup_uncertainty 0.4

create_clock -name clk -period $clk_period [get_ports clk]
# The neighbouring blocks' flops take the same chip clock through trees like this block's own, which
# the chip's clock plan balances: a virtual clock stands for them, its source latency the insertion
# delay of such a tree at the fast corner, where hold is signed off (0.80 to 0.83 ns from the clk pin
# to the shaper's flops, make pnr-shaper). Before the block's own tree is built, clk carries the same
# figure as its ideal latency; once the flow propagates clk, the built tree's delays replace it.
set clk_tree_latency 0.8
set_clock_latency $clk_tree_latency [get_clocks clk]
create_clock -name clk_neighbour -period $clk_period
set_clock_latency -source $clk_tree_latency [get_clocks clk_neighbour]
set_clock_uncertainty -setup $clk_setup_uncertainty [get_clocks {clk clk_neighbour}]

set data_inputs [all_inputs -no_clocks]
# Latest arrivals (setup): the fifth of the period above.
set_input_delay -max [expr {$clk_period * $io_fraction}] -clock clk_neighbour $data_inputs
set_output_delay -max [expr {$clk_period * $io_fraction}] -clock clk_neighbour [all_outputs]
# Earliest arrivals (hold), from the kit's ff_n40C_1v95 Liberty: a neighbouring flop beside the pin,
# with no wire, changes its output 0.166 ns after its clock at the earliest (dfxtp_1, the least
# clock-to-Q of the library's flops), and a receiving flop needs its input held up to 0.025 ns
# after its clock (dfrtp_4, the largest hold requirement). The two blocks' clock trees may differ by
# 0.1 ns at their leaves. So an input may change 0.166 - 0.1 ns after the neighbour's clock edge,
# and an output must hold 0.025 + 0.1 ns after it.
set clk_to_q_min 0.166
set flop_hold_max 0.025
set clk_skew_between_blocks 0.1
set_input_delay -min [expr {$clk_to_q_min - $clk_skew_between_blocks}] -clock clk_neighbour \
  $data_inputs
set_output_delay -min [expr {-($flop_hold_max + $clk_skew_between_blocks)}] -clock clk_neighbour \
  [all_outputs]

# A port is driven by a mid-size buffer of the neighbouring block and every output sees a few
# cell inputs and a short chip-level wire.
set_driving_cell -lib_cell sky130_fd_sc_hd__buf_4 -pin X $data_inputs
set_load 0.02 [all_outputs]

# rst_n reaches only the reset synchronizer's two flops, on their asynchronous clear pins:
# assertion needs no timing and the release is resynchronized there. The synchronizer's output,
# which clears every other flop, is timed as an ordinary recovery and removal check.
set_false_path -from [get_ports rst_n]
