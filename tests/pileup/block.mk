# The pile-up rejector's benches: the model's checks, the unit and top benches. The model's
# makefile comes first: the top bench's prerequisites name its vector folders.
pileup_TESTS :=
pileup_TESTS += pileup-model
pileup_TESTS += pileup-line
pileup_TESTS += pileup-inspect
pileup_TESTS += pileup-top

include tests/pileup/model/bench.mk
include tests/pileup/unit/line/bench.mk
include tests/pileup/unit/inspect/bench.mk
include tests/pileup/top/bench.mk
