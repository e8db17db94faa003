# The baseline restorer's benches: the model's checks, the unit benches and the top-level bench.
baseline_TESTS :=
baseline_TESTS += baseline-model
include tests/baseline/model/bench.mk
baseline_TESTS += baseline-gate
include tests/baseline/unit/gate/bench.mk
baseline_TESTS += baseline-guard
include tests/baseline/unit/guard/bench.mk
baseline_TESTS += baseline-window
include tests/baseline/unit/window/bench.mk
baseline_TESTS += baseline-top
include tests/baseline/top/bench.mk
