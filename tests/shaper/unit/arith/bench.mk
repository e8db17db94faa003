# test-arith: Booth partial products, carry-save tree and adder against a plain multiply-add.
# Builds into $(BUILD)/arith; the bench finds the arithmetic modules in rtl/ by module name.
ARITH_BUILD := $(BUILD)/arith
ARITH_TB_DIR := tests/shaper/unit/arith
ARITH_TB_SRC := $(ARITH_TB_DIR)/tb_arith_pkg.sv $(ARITH_TB_DIR)/tb_arith_booth_case.sv \
  $(ARITH_TB_DIR)/tb_arith_csa_case.sv $(ARITH_TB_DIR)/tb_arith_closing_case.sv \
  $(ARITH_TB_DIR)/tb_opah_arith.sv
# The RTL folder searched for the units; a copy with a planted fault can be put in its place.
ARITH_RTL_DIR ?= rtl
ARITH_SEED := 11

.PHONY: test-arith
test-arith:
	@$(call require,$(VERILATOR))
	@mkdir -p $(ARITH_BUILD)
	$(VERILATOR) $(BENCH_VFLAGS) -Mdir $(ARITH_BUILD)/obj --top-module tb_opah_arith \
	  $(RTL_VLT) $(ARITH_RTL_DIR)/opah_pkg.sv -y $(ARITH_RTL_DIR) $(ARITH_TB_SRC) \
	  > $(ARITH_BUILD)/build.log 2>&1 || { tail -n 40 $(ARITH_BUILD)/build.log; exit 1; }
	timeout 600 $(ARITH_BUILD)/obj/Vtb_opah_arith $(BENCH_RUNFLAGS) +verilator+seed+$(ARITH_SEED) \
	  $(call bench_cov_file,arith) \
	  2>&1 | tee $(ARITH_BUILD)/run.log
	@grep -q '^PASS tb_opah_arith:' $(ARITH_BUILD)/run.log \
	  || { echo "test-arith: no PASS line" >&2; exit 1; }
