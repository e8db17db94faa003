# The readout block's benches: the model's checks, the unit benches and the top-level bench.
readout_TESTS :=
readout_TESTS += readout-model
readout_TESTS += readout-ram
readout_TESTS += readout-window
readout_TESTS += readout-fifo
readout_TESTS += readout-sequencer
readout_TESTS += readout-top

include tests/readout/unit/ram/bench.mk
include tests/readout/unit/window/bench.mk
include tests/readout/unit/fifo/bench.mk
include tests/readout/unit/sequencer/bench.mk
include tests/readout/model/bench.mk
include tests/readout/top/bench.mk
