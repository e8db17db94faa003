# test-biquad: opah_biquad against the model's Section, every output bit every cycle, with the
# biquad checker bound. Four builds: section 0 form and later-section form, at the default and the
# reduced parameters. Builds into $(BUILD)/biquad/<form>/; vectors are generated there.
BIQUAD_BUILD := $(BUILD)/biquad
BIQUAD_TB_DIR := tests/shaper/unit/biquad
BIQUAD_TB_SRC := tests/shaper/checkers/opah_biquad_checker.sv tests/shaper/checkers/opah_biquad_bind.sv \
  $(BIQUAD_TB_DIR)/tb_opah_biquad.sv
# The RTL folder searched for the units; a copy with a planted fault can be put in its place.
BIQUAD_RTL_DIR ?= rtl
BIQUAD_SIM_SEED := 7

# form: DATA_W COEF_W COEF_FRAC GUARD_W INPUT_FRAC_W vector-seed
BIQUAD_FORM_default_s0 := 16 27 24 17 0 101
BIQUAD_FORM_default_sn := 16 27 24 17 17 102
BIQUAD_FORM_reduced_s0 := 8 12 10 4 0 103
BIQUAD_FORM_reduced_sn := 8 12 10 4 4 104
BIQUAD_FORMS := default_s0 default_sn reduced_s0 reduced_sn

# $(1): form name. Generates the vectors, builds the bench at the form's parameters and runs it.
define biquad_form_rule
.PHONY: test-biquad-$(1)
test-biquad-$(1):
	@$$(call require,$$(VERILATOR))
	@$$(call require,$$(PYTHON))
	@mkdir -p $$(BIQUAD_BUILD)/$(1)
	@set -- $$(BIQUAD_FORM_$(1)); \
	$$(PYTHON) $$(BIQUAD_TB_DIR)/gen_biquad_vectors.py --data-w $$$$1 --coef-w $$$$2 \
	  --coef-frac $$$$3 --guard-w $$$$4 --input-frac-w $$$$5 --seed $$$$6 \
	  --out $$(BIQUAD_BUILD)/$(1)/vectors.vec; \
	$$(VERILATOR) $$(BENCH_VFLAGS) -Mdir $$(BIQUAD_BUILD)/$(1)/obj --top-module tb_opah_biquad \
	  -GDATA_W=$$$$1 -GCOEF_W=$$$$2 -GCOEF_FRAC=$$$$3 -GGUARD_W=$$$$4 -GINPUT_FRAC_W=$$$$5 \
	  $$(RTL_VLT) $$(BIQUAD_RTL_DIR)/opah_pkg.sv -y $$(BIQUAD_RTL_DIR) $$(BIQUAD_TB_SRC) \
	  > $$(BIQUAD_BUILD)/$(1)/build.log 2>&1 || { tail -n 40 $$(BIQUAD_BUILD)/$(1)/build.log; exit 1; }
	timeout 600 $$(BIQUAD_BUILD)/$(1)/obj/Vtb_opah_biquad $$(BENCH_RUNFLAGS) \
	  +verilator+seed+$$(BIQUAD_SIM_SEED) +vectors=$$(BIQUAD_BUILD)/$(1)/vectors.vec \
	  $$(call bench_cov_file,biquad_$(1)) \
	  2>&1 | tee $$(BIQUAD_BUILD)/$(1)/run.log
	@grep -q '^PASS tb_opah_biquad:' $$(BIQUAD_BUILD)/$(1)/run.log \
	  || { echo "test-biquad-$(1): no PASS line" >&2; exit 1; }
endef
$(foreach form,$(BIQUAD_FORMS),$(eval $(call biquad_form_rule,$(form))))

.PHONY: test-biquad
test-biquad: $(addprefix test-biquad-,$(BIQUAD_FORMS))
