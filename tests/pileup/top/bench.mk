# test-pileup-top: the top-level bench of opah_pileup on every case of the reference model's
# vectors (tests/pileup/model/bench.mk), one build at the default parameters and one at the
# reduced set, every pile-up checker bound. Each case compares every output every cycle against
# the model, checks every decision, its stamp and the counters against the specification's rules
# rebuilt in the bench from the input pins, and pairs the decisions with the model's trigger list;
# the PASS line sums the targets over the cases and fails when one is missed: one decision per
# trigger of the history (the others dropped by a flush or reset, each as the model), the decision
# latency exactly POST + 4 clocks for every decided trigger, measured from its pins cycle, the
# accepted fraction of the Poisson cases beside the model's and (1 - p)^(PRE + POST), and every
# cover point hit.
PILEUP_TOP_BUILD ?= $(BUILD)/pileup-top
PILEUP_TOP_TB_DIR := tests/pileup/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own
# PILEUP_TOP_BUILD).
PILEUP_TOP_RTL_DIR ?= $(RTL_DIR)
PILEUP_TOP_RTL_SRC = $(patsubst $(RTL_DIR)/%,$(PILEUP_TOP_RTL_DIR)/%,$(call block_src,pileup)) \
  $(pileup_MODELS)
PILEUP_TOP_TB_SRC := $(addprefix tests/common/,tb_text_pkg.sv tb_vector_pkg.sv \
  tb_bench_clock.sv) $(addprefix $(PILEUP_TOP_TB_DIR)/, \
  tb_opah_pileup_if.sv tb_opah_pileup_pkg.sv tb_opah_pileup.sv)
# Every checker of the block and their binds: the top's, the history's, the units' and the RAM
# wrapper's.
PILEUP_TOP_CHECKERS := $(addprefix tests/pileup/checkers/,opah_pileup_checker.sv \
  opah_pileup_history_checker.sv opah_pileup_settings_checker.sv \
  opah_pileup_inspect_checker.sv opah_pileup_line_checker.sv opah_pileup_decide_checker.sv \
  opah_pileup_counters_checker.sv) tests/readout/checkers/opah_ram_1r1w_checker.sv \
  tests/pileup/checkers/opah_pileup_binds.sv
PILEUP_TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_pileup \
  -o Vtb_opah_pileup $(call block_vlt,pileup) $(PILEUP_TOP_RTL_SRC) $(PILEUP_TOP_CHECKERS) \
  $(PILEUP_TOP_TB_SRC)
PILEUP_TOP_BIN := $(PILEUP_TOP_BUILD)/default/Vtb_opah_pileup
PILEUP_TOP_BIN_REDUCED := $(PILEUP_TOP_BUILD)/reduced/Vtb_opah_pileup
PILEUP_TOP_SEED := 41
PILEUP_TOP_SEED_REDUCED := 42
PILEUP_TOP_RUN_TIMEOUT := 120
# Extra run flags, for instance +checkers_only on a planted fault.
PILEUP_TOP_RUNFLAGS ?=

$(PILEUP_TOP_BIN): $(PILEUP_TOP_RTL_SRC) $(call block_vlt,pileup) $(PILEUP_TOP_CHECKERS) \
    $(PILEUP_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(PILEUP_TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(PILEUP_TOP_BIN_REDUCED): $(PILEUP_TOP_RTL_SRC) $(call block_vlt,pileup) \
    $(PILEUP_TOP_CHECKERS) $(PILEUP_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(PILEUP_TOP_VFLAGS) $(addprefix -G,$(pileup_REDUCED)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs every case of one set: $(1) binary, $(2) vector folder, $(3) run folder, $(4) label,
# $(5) seed. A case list that misses a written .vec file, or a .vec without its summary or its
# trigger list, fails.
define pileup_top_run_set
written=$$(ls $(2)/*.vec 2>/dev/null | wc -l); \
if [ "$$written" -ne $(words $(PILEUP_VECTOR_CASES)) ]; then \
  echo "FAIL $(4): $$written vector files in $(2), $(words $(PILEUP_VECTOR_CASES)) cases listed"; \
  fail=1; \
fi; \
for case in $(PILEUP_VECTOR_CASES); do \
  vec=$(2)/$$case.vec; sum=$(2)/$$case.sum; trig=$(2)/$$case.trig; log=$(3)/$$case.log; \
  if [ ! -f $$vec ] || [ ! -f $$sum ] || [ ! -f $$trig ]; then \
    echo "FAIL $(4)/$$case: $$vec, $$sum or $$trig missing"; fail=1; \
  elif timeout $(PILEUP_TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(5) \
      +vec=$$vec +sum=$$sum +trig=$$trig +case=$$case $(PILEUP_TOP_RUNFLAGS) \
      $(call bench_cov_file,$(subst -,_,$(4))_$$case) > $$log 2>&1 \
      && grep -q "^PASS pileup-top/$$case:" $$log; then \
    sed -n "s|^PASS pileup-top/|PASS $(4)/|p" $$log; \
  else tail -n 15 $$log; echo "FAIL $(4)/$$case: see $$log"; fail=1; fi; \
done
endef

# Figures of one set from its runs' FIGURES lines: $(1) run folder. Prints the runs, triggers,
# decided, dropped by flush and by reset, decisions measured, the range of latency - POST and of
# the latency in clocks.
define pileup_top_figures
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    runs++; trigs += f["triggers"]; decided += f["decided"]; flushed += f["dropped_flush"]; \
    reset += f["dropped_reset"]; \
    if (f["measured"] > 0) { \
      measured += f["measured"]; \
      if (omin == "" || f["offset_min"] + 0 < omin) omin = f["offset_min"] + 0; \
      if (omax == "" || f["offset_max"] + 0 > omax) omax = f["offset_max"] + 0; \
      if (lmin == "" || f["latency_min"] + 0 < lmin) lmin = f["latency_min"] + 0; \
      if (lmax == "" || f["latency_max"] + 0 > lmax) lmax = f["latency_max"] + 0; } } \
  END { printf "%d %d %d %d %d %d %s %s %s %s\n", runs, trigs, decided, flushed, reset, \
    measured, (omin == "" ? "-" : omin), (omax == "" ? "-" : omax), (lmin == "" ? "-" : lmin), \
    (lmax == "" ? "-" : lmax) }'
endef

# The accepted fractions of the Poisson cases of one set: $(1) run folder, $(2) label. Prints per
# case the fraction of the decisions and of those not vetoed, each beside the model's, and the
# expectation (1 - p)^(PRE + POST) of a train without veto.
define pileup_top_fractions
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    if (f["p"] != "none") printf " %s %s %s of the decisions (model %s), %s of those not vetoed" \
      " (model %s), (1 - p)^(PRE + POST) %s at p %s;", "$(2)", f["case"], f["fraction"], \
      f["model_fraction"], f["live"], f["model_live"], f["theory"], f["p"] }'
endef

.PHONY: test-pileup-top
test-pileup-top: $(PILEUP_TOP_BIN) $(PILEUP_TOP_BIN_REDUCED) $(PILEUP_VECTORS_DIR)/stamp \
    $(PILEUP_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(PILEUP_TOP_BUILD)/runs $(PILEUP_TOP_BUILD)/runs-reduced
	@rm -f $(PILEUP_TOP_BUILD)/runs/* $(PILEUP_TOP_BUILD)/runs-reduced/*
	@fail=0; \
	$(call pileup_top_run_set,$(PILEUP_TOP_BIN),$(PILEUP_VECTORS_DIR),$(PILEUP_TOP_BUILD)/runs,pileup-top,$(PILEUP_TOP_SEED)); \
	$(call pileup_top_run_set,$(PILEUP_TOP_BIN_REDUCED),$(PILEUP_VECTORS_REDUCED_DIR),$(PILEUP_TOP_BUILD)/runs-reduced,pileup-top-reduced,$(PILEUP_TOP_SEED_REDUCED)); \
	cat $(PILEUP_TOP_BUILD)/runs/*.log $(PILEUP_TOP_BUILD)/runs-reduced/*.log \
	  | awk '/^COVER / { seen = 1; name = $$2 "." $$3; hits[name] += $$4 } \
	    END { if (!seen) { print "FAIL pileup-top: no cover counts, the checkers are not bound"; exit 1 } \
	          total = 0; hit = 0; missed = ""; \
	          for (point in hits) { total++; if (hits[point] > 0) hit++; else missed = missed " " point } \
	          printf "%d/%d%s\n", hit, total, (missed == "" ? "" : ", never hit:" missed); \
	          exit (missed != "") }' \
	  > $(PILEUP_TOP_BUILD)/cover.txt \
	  || { echo "FAIL pileup-top: cover points $$(cat $(PILEUP_TOP_BUILD)/cover.txt)"; fail=1; }; \
	read -r runs trigs decided flushed reset measured omin omax lmin lmax \
	  < <($(call pileup_top_figures,$(PILEUP_TOP_BUILD)/runs)); \
	read -r runs_r trigs_r decided_r flushed_r reset_r measured_r omin_r omax_r lmin_r lmax_r \
	  < <($(call pileup_top_figures,$(PILEUP_TOP_BUILD)/runs-reduced)); \
	for set in "default $$runs $$trigs $$decided $$flushed $$reset $$measured $$omin $$omax" \
	    "reduced $$runs_r $$trigs_r $$decided_r $$flushed_r $$reset_r $$measured_r $$omin_r $$omax_r"; do \
	  set -- $$set; \
	  if [ "$$2" -ne $(words $(PILEUP_VECTOR_CASES)) ]; then \
	    echo "FAIL pileup-top: $$2 of $(words $(PILEUP_VECTOR_CASES)) cases passed at the $$1 set"; \
	    fail=1; continue; \
	  fi; \
	  if [ "$$7" -eq 0 ] || [ "$$7" -ne "$$4" ] || [ "$$3" -ne $$(($$4 + $$5 + $$6)) ]; then \
	    echo "FAIL pileup-top: $$1 set: $$3 triggers, $$4 decided, $$7 decisions measured," \
	      "$$5 + $$6 dropped"; fail=1; \
	  fi; \
	  if [ "$$8" != 4 ] || [ "$$9" != 4 ]; then \
	    echo "FAIL pileup-top: $$1 set: decision latency POST + $$8 .. POST + $$9 clocks, the" \
	      "specification POST + 4"; fail=1; \
	  fi; \
	done; \
	fractions="$$($(call pileup_top_fractions,$(PILEUP_TOP_BUILD)/runs,default))"; \
	fractions="$$fractions$$($(call pileup_top_fractions,$(PILEUP_TOP_BUILD)/runs-reduced,reduced))"; \
	[ -n "$$fractions" ] || { echo "FAIL pileup-top: no Poisson case measured"; fail=1; }; \
	[ $$fail -eq 0 ] || { echo "test-pileup-top: failed" >&2; exit 1; }; \
	echo "PASS pileup-top: $$runs cases at the default set, $$runs_r at the reduced set, every" \
	  "output every cycle as the model and as the specification's rules rebuilt from the pins;" \
	  "one decision per trigger: $$trigs + $$trigs_r triggers, $$decided + $$decided_r decided" \
	  "once each in trigger order, $$flushed + $$flushed_r dropped by a flush and $$reset +" \
	  "$$reset_r by a reset (each as the model's trigger list); decision latency POST +" \
	  "$$omin..$$omax (default), POST + $$omin_r..$$omax_r (reduced) clocks for every one of the" \
	  "$$measured + $$measured_r decisions (spec POST + 4; $$lmin..$$lmax and $$lmin_r..$$lmax_r" \
	  "clocks), measured from the trigger's pins cycle; accepted fraction of the Poisson" \
	  "cases:$$fractions cover points hit $$(cat $(PILEUP_TOP_BUILD)/cover.txt)"
