# test-trapezoid-top: the top-level bench of opah_trapezoid on every case of the reference model's
# vectors (tests/trapezoid/model/bench.mk), one build at the default parameters (line 2 in two macro
# tiles, simulated by the project's macro model) and one at the reduced set (flops), every
# trapezoid checker and the RAM wrapper's bound. Each case compares every output every cycle and
# the sample and event counts against the model; the PASS line gives the throughput, the trapezoid
# and energy latencies, the largest error to the float64 reference and the flat top of the
# matched-M case, measured from the outputs, and fails when a target is missed.
TRAPEZOID_TOP_BUILD ?= $(BUILD)/trapezoid-top
TRAPEZOID_TOP_TB_DIR := tests/trapezoid/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own
# TRAPEZOID_TOP_BUILD).
TRAPEZOID_TOP_RTL_DIR ?= $(RTL_DIR)
TRAPEZOID_TOP_RTL_SRC = $(patsubst $(RTL_DIR)/%,$(TRAPEZOID_TOP_RTL_DIR)/%, \
  $(call block_src,trapezoid)) $(trapezoid_MODELS)
TRAPEZOID_TOP_TB_SRC := $(addprefix tests/common/,tb_text_pkg.sv tb_vector_pkg.sv \
  tb_bench_clock.sv) $(addprefix $(TRAPEZOID_TOP_TB_DIR)/, \
  tb_opah_trapezoid_if.sv tb_opah_trapezoid_pkg.sv tb_opah_trapezoid.sv)
# Every checker of the block and their binds, and the RAM wrapper's checker with its own bind.
TRAPEZOID_TOP_CHECKERS := $(addprefix tests/trapezoid/checkers/,opah_trapezoid_checker.sv \
  opah_trapezoid_delay_line_checker.sv opah_trapezoid_scale_checker.sv \
  opah_trapezoid_peak_checker.sv opah_trapezoid_binds.sv) \
  tests/readout/checkers/opah_ram_1r1w_checker.sv tests/trapezoid/checkers/opah_trapezoid_ram_bind.sv
TRAPEZOID_TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_trapezoid \
  -o Vtb_opah_trapezoid $(call block_vlt,trapezoid) $(TRAPEZOID_TOP_RTL_SRC) \
  $(TRAPEZOID_TOP_CHECKERS) $(TRAPEZOID_TOP_TB_SRC)
TRAPEZOID_TOP_BIN := $(TRAPEZOID_TOP_BUILD)/default/Vtb_opah_trapezoid
TRAPEZOID_TOP_BIN_REDUCED := $(TRAPEZOID_TOP_BUILD)/reduced/Vtb_opah_trapezoid
TRAPEZOID_TOP_SEED := 21
TRAPEZOID_TOP_SEED_REDUCED := 22
TRAPEZOID_TOP_RUN_TIMEOUT := 60
# The matched-M cases: every trigger starts a pulse whose flat top and tail are measured.
TRAPEZOID_TOP_FLAT_CASES := exp_matched
# The specification's targets, in clocks and output LSB.
TRAPEZOID_TOP_LATENCY := 4
TRAPEZOID_TOP_ERROR_TARGET := 1
TRAPEZOID_TOP_FLAT_TARGET := 1

$(TRAPEZOID_TOP_BIN): $(TRAPEZOID_TOP_RTL_SRC) $(call block_vlt,trapezoid) \
    $(TRAPEZOID_TOP_CHECKERS) $(TRAPEZOID_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(TRAPEZOID_TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(TRAPEZOID_TOP_BIN_REDUCED): $(TRAPEZOID_TOP_RTL_SRC) $(call block_vlt,trapezoid) \
    $(TRAPEZOID_TOP_CHECKERS) $(TRAPEZOID_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(TRAPEZOID_TOP_VFLAGS) $(addprefix -G,$(trapezoid_REDUCED)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs every case of one set: $(1) binary, $(2) vector folder, $(3) run folder, $(4) label,
# $(5) seed. A case list that misses a written .vec file, or a case without its .ref or .sum,
# fails.
define trapezoid_top_run_set
written=$$(ls $(2)/*.vec 2>/dev/null | wc -l); \
if [ "$$written" -ne $(words $(TRAPEZOID_VECTOR_CASES)) ]; then \
  echo "FAIL $(4): $$written vector files in $(2), $(words $(TRAPEZOID_VECTOR_CASES)) cases listed"; \
  fail=1; \
fi; \
for case in $(TRAPEZOID_VECTOR_CASES); do \
  vec=$(2)/$$case.vec; ref=$(2)/$$case.ref; sum=$(2)/$$case.sum; log=$(3)/$$case.log; \
  flat=""; for flat_case in $(TRAPEZOID_TOP_FLAT_CASES); do \
    [ "$$case" = "$$flat_case" ] && flat=+flat_top; done; \
  if [ ! -f $$vec ] || [ ! -f $$ref ] || [ ! -f $$sum ]; then \
    echo "FAIL $(4)/$$case: $$vec, $$ref or $$sum missing"; fail=1; \
  elif timeout $(TRAPEZOID_TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(5) \
      +vec=$$vec +ref=$$ref +sum=$$sum +case=$$case $$flat \
      $(call bench_cov_file,$(subst -,_,$(4))_$$case) > $$log 2>&1 \
      && grep -q "^PASS trapezoid-top/$$case:" $$log; then \
    sed -n "s|^PASS trapezoid-top/|PASS $(4)/|p" $$log; \
  else tail -n 15 $$log; echo "FAIL $(4)/$$case: see $$log"; fail=1; fi; \
done
endef

# Figures of one set from its runs' FIGURES lines, in this order: runs, cycles, latency count, min,
# max, consecutive samples, their outputs, longest stretch, events, trigger-to-event min, max,
# energy-sample-to-event min, max, gap-free events, their offset over peak_delay min, max, largest
# trapezoid error, its samples, largest energy error, its events, flat-top pulses, span, tail.
define trapezoid_top_figures
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    runs++; cycles += f["cycles"]; \
    if (f["latency_count"] > 0) { lat += f["latency_count"]; \
      if (lmin == "" || f["latency_min"] + 0 < lmin) lmin = f["latency_min"] + 0; \
      if (lmax == "" || f["latency_max"] + 0 > lmax) lmax = f["latency_max"] + 0; } \
    ss += f["stretch_samples"]; so += f["stretch_outputs"]; \
    if (f["stretch_longest"] + 0 > longest) longest = f["stretch_longest"] + 0; \
    if (f["energy_count"] > 0) { ev += f["energy_count"]; \
      if (emin == "" || f["energy_latency_min"] + 0 < emin) emin = f["energy_latency_min"] + 0; \
      if (emax == "" || f["energy_latency_max"] + 0 > emax) emax = f["energy_latency_max"] + 0; \
      if (pmin == "" || f["pipeline_min"] + 0 < pmin) pmin = f["pipeline_min"] + 0; \
      if (pmax == "" || f["pipeline_max"] + 0 > pmax) pmax = f["pipeline_max"] + 0; } \
    if (f["gapless"] > 0) { gl += f["gapless"]; \
      if (omin == "" || f["offset_min"] + 0 < omin) omin = f["offset_min"] + 0; \
      if (omax == "" || f["offset_max"] + 0 > omax) omax = f["offset_max"] + 0; } \
    if (f["trap_error_count"] > 0) { te_n += f["trap_error_count"]; \
      if (f["trap_error"] + 0 > te) te = f["trap_error"] + 0; } \
    if (f["energy_error_count"] > 0) { ee_n += f["energy_error_count"]; \
      if (f["energy_error"] + 0 > ee) ee = f["energy_error"] + 0; } \
    if (f["flat"] > 0) { fp += f["flat"]; \
      if (f["span"] + 0 > fs) fs = f["span"] + 0; if (f["tail"] + 0 > ft) ft = f["tail"] + 0; } } \
  END { printf "%d %d %d %s %s %d %d %d %d %s %s %s %s %d %s %s %.4f %d %.4f %d %d %d %d\n", \
    runs, cycles, lat, (lmin == "" ? "-" : lmin), (lmax == "" ? "-" : lmax), ss, so, longest, \
    ev, (emin == "" ? "-" : emin), (emax == "" ? "-" : emax), (pmin == "" ? "-" : pmin), \
    (pmax == "" ? "-" : pmax), gl, (omin == "" ? "-" : omin), (omax == "" ? "-" : omax), \
    te, te_n, ee, ee_n, fp, fs, ft }'
endef

.PHONY: test-trapezoid-top
test-trapezoid-top: $(TRAPEZOID_TOP_BIN) $(TRAPEZOID_TOP_BIN_REDUCED) \
    $(TRAPEZOID_VECTORS_DIR)/stamp $(TRAPEZOID_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(TRAPEZOID_TOP_BUILD)/runs $(TRAPEZOID_TOP_BUILD)/runs-reduced
	@rm -f $(TRAPEZOID_TOP_BUILD)/runs/* $(TRAPEZOID_TOP_BUILD)/runs-reduced/*
	@fail=0; \
	$(call trapezoid_top_run_set,$(TRAPEZOID_TOP_BIN),$(TRAPEZOID_VECTORS_DIR),$(TRAPEZOID_TOP_BUILD)/runs,trapezoid-top,$(TRAPEZOID_TOP_SEED)); \
	$(call trapezoid_top_run_set,$(TRAPEZOID_TOP_BIN_REDUCED),$(TRAPEZOID_VECTORS_REDUCED_DIR),$(TRAPEZOID_TOP_BUILD)/runs-reduced,trapezoid-top-reduced,$(TRAPEZOID_TOP_SEED_REDUCED)); \
	cat $(TRAPEZOID_TOP_BUILD)/runs/*.log $(TRAPEZOID_TOP_BUILD)/runs-reduced/*.log \
	  | awk '/^COVER / { seen = 1; scope = $$2; sub(/^[^.]*\./, "", scope); \
	      gsub(/\.unnamedblk[0-9]+/, "", scope); \
	      name = scope "." $$3; hits[name] += $$4 } \
	    END { if (!seen) { print "no cover counts, the checkers are not bound"; exit 1 } \
	          total = 0; hit = 0; missed = ""; \
	          for (point in hits) { total++; if (hits[point] > 0) hit++; else missed = missed " " point } \
	          printf "%d/%d%s\n", hit, total, (missed == "" ? "" : ", never hit:" missed) }' \
	  > $(TRAPEZOID_TOP_BUILD)/cover.txt \
	  || { echo "FAIL trapezoid-top: $$(cat $(TRAPEZOID_TOP_BUILD)/cover.txt)"; fail=1; }; \
	read -r runs cycles lat lmin lmax ss so longest ev emin emax pmin pmax gl omin omax \
	  te te_n ee ee_n fp fs ft < <($(call trapezoid_top_figures,$(TRAPEZOID_TOP_BUILD)/runs)); \
	read -r runs_r cycles_r lat_r lmin_r lmax_r ss_r so_r longest_r ev_r emin_r emax_r pmin_r \
	  pmax_r gl_r omin_r omax_r te_r te_n_r ee_r ee_n_r fp_r fs_r ft_r \
	  < <($(call trapezoid_top_figures,$(TRAPEZOID_TOP_BUILD)/runs-reduced)); \
	for set in "default $$lat $$lmin $$lmax $$ss $$so $$ev $$pmin $$pmax $$gl $$omin $$omax $$te $$te_n $$ee $$ee_n $$fp $$fs $$ft" \
	    "reduced $$lat_r $$lmin_r $$lmax_r $$ss_r $$so_r $$ev_r $$pmin_r $$pmax_r $$gl_r $$omin_r $$omax_r $$te_r $$te_n_r $$ee_r $$ee_n_r $$fp_r $$fs_r $$ft_r"; do \
	  set -- $$set; \
	  if [ "$$2" -eq 0 ] || [ "$$3" != $(TRAPEZOID_TOP_LATENCY) ] || [ "$$4" != $(TRAPEZOID_TOP_LATENCY) ]; then \
	    echo "FAIL trapezoid-top: $$1 set: trapezoid latency $$3..$$4 over $$2 samples," \
	      "the specification $(TRAPEZOID_TOP_LATENCY)"; fail=1; fi; \
	  if [ "$$5" -eq 0 ] || [ "$$5" -ne "$$6" ]; then \
	    echo "FAIL trapezoid-top: $$1 set: $$6 trap_valid clocks for $$5 consecutive samples"; \
	    fail=1; fi; \
	  if [ "$$7" -eq 0 ] || [ "$$8" != $(TRAPEZOID_TOP_LATENCY) ] || [ "$$9" != $(TRAPEZOID_TOP_LATENCY) ] \
	      || [ "$${10}" -eq 0 ] || [ "$${11}" != $(TRAPEZOID_TOP_LATENCY) ] \
	      || [ "$${12}" != $(TRAPEZOID_TOP_LATENCY) ]; then \
	    echo "FAIL trapezoid-top: $$1 set: energy sample to event $$8..$$9 over $$7 events," \
	      "trigger to event peak_delay + $${11}..$${12} over $${10} gap-free events"; fail=1; fi; \
	  if [ "$${14}" -eq 0 ] || [ "$${16}" -eq 0 ] \
	      || ! awk -v t="$${13}" -v e="$${15}" 'BEGIN { exit !(t <= $(TRAPEZOID_TOP_ERROR_TARGET) && e <= $(TRAPEZOID_TOP_ERROR_TARGET)) }'; then \
	    echo "FAIL trapezoid-top: $$1 set: error to float64 trap $${13} LSB over $${14}," \
	      "energy $${15} over $${16} (target $(TRAPEZOID_TOP_ERROR_TARGET))"; fail=1; fi; \
	  if [ "$${17}" -eq 0 ] || [ "$${18}" -gt $(TRAPEZOID_TOP_FLAT_TARGET) ] \
	      || [ "$${19}" -gt $(TRAPEZOID_TOP_FLAT_TARGET) ]; then \
	    echo "FAIL trapezoid-top: $$1 set: flat-top span $${18}, tail $${19} LSB over $${17}" \
	      "pulses (target $(TRAPEZOID_TOP_FLAT_TARGET))"; fail=1; fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "test-trapezoid-top: failed" >&2; exit 1; }; \
	tput=$$(awk -v o=$$so -v s=$$ss -v o2=$$so_r -v s2=$$ss_r \
	  'BEGIN { printf "%.3f", (o + o2) / (s + s2) }'); \
	echo "PASS trapezoid-top: $$runs cases at the default set ($$cycles cycles), $$runs_r at the" \
	  "reduced set ($$cycles_r), every output every cycle as the model, samples and events" \
	  "counted as the model; throughput $$tput samples/clock ($$so + $$so_r trap_valid clocks" \
	  "for $$ss + $$ss_r consecutive samples, longest stretch $$longest and $$longest_r);" \
	  "trapezoid latency $$lmin..$$lmax clocks (default), $$lmin_r..$$lmax_r (reduced) over" \
	  "$$lat + $$lat_r samples (spec LATENCY $(TRAPEZOID_TOP_LATENCY));" \
	  "energy event trigger to energy_valid $$emin..$$emax and $$emin_r..$$emax_r clocks =" \
	  "peak_delay + $$omin..$$omax and + $$omin_r..$$omax_r over $$gl + $$gl_r gap-free events," \
	  "energy sample to event $$pmin..$$pmax and $$pmin_r..$$pmax_r over $$ev + $$ev_r events;" \
	  "largest error to the float64 reference trap $$te LSB, energy $$ee LSB (default, over" \
	  "$$te_n samples and $$ee_n events), $$te_r and $$ee_r (reduced), target" \
	  "$(TRAPEZOID_TOP_ERROR_TARGET); exp_matched flat-top span $$fs, tail $$ft LSB (default," \
	  "$$fp pulses), $$fs_r and $$ft_r (reduced, $$fp_r), target $(TRAPEZOID_TOP_FLAT_TARGET);" \
	  "cover points hit $$(cat $(TRAPEZOID_TOP_BUILD)/cover.txt)"
