# The trapezoidal filter's benches: the model's checks, the unit benches and the top-level bench.
trapezoid_TESTS :=
trapezoid_TESTS += trapezoid-model
trapezoid_TESTS += trapezoid-delay
trapezoid_TESTS += trapezoid-mult
trapezoid_TESTS += trapezoid-accum
trapezoid_TESTS += trapezoid-scale
trapezoid_TESTS += trapezoid-peak
trapezoid_TESTS += trapezoid-top

include tests/trapezoid/model/bench.mk
include tests/trapezoid/unit/delay/bench.mk
include tests/trapezoid/unit/mult/bench.mk
include tests/trapezoid/unit/accum/bench.mk
include tests/trapezoid/unit/scale/bench.mk
include tests/trapezoid/unit/peak/bench.mk
include tests/trapezoid/top/bench.mk
