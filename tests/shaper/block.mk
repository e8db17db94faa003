# The shaper's benches: the model's checks, the unit benches and the top-level bench.
shaper_TESTS := model arith biquad loader disc stages top

include tests/shaper/model/bench.mk
include tests/shaper/unit/arith/bench.mk
include tests/shaper/unit/biquad/bench.mk
include tests/shaper/unit/loader/bench.mk
include tests/shaper/unit/disc/bench.mk
include tests/shaper/unit/stages/bench.mk
include tests/shaper/top/bench.mk
