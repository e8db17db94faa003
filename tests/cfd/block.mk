# The constant-fraction discriminator's benches: the model's checks, the unit and top benches.
cfd_TESTS :=
cfd_TESTS += cfd-model
cfd_TESTS += cfd-divider
cfd_TESTS += cfd-delay
cfd_TESTS += cfd-arming
cfd_TESTS += cfd-top

include tests/cfd/model/bench.mk
include tests/cfd/unit/divider/bench.mk
include tests/cfd/unit/delay/bench.mk
include tests/cfd/unit/arming/bench.mk
include tests/cfd/top/bench.mk
