# test-baseline-top: the top-level bench of opah_baseline on every case of the model's vectors, one
# build at the default parameters (the window in macro tiles, the project's macro model) and one at
# the reduced set (flops), every checker bound; every output every cycle against the model. The
# PASS line gives, from the pins: outputs per registered sample, latency beyond G (the spec's 3),
# the drift cases' deviation from the true baseline beside the model's, the shut cases' recovery
# (every output from the Shut limit's bound on restored within the band, outside the withdrawn and
# held span t - G .. t + H of every trigger t; a miss fails the case); every cover point hit.
BASELINE_TOP_BUILD ?= $(BUILD)/baseline-top
BASELINE_TOP_TB_DIR := tests/baseline/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own
# BASELINE_TOP_BUILD).
BASELINE_TOP_RTL_DIR ?= $(RTL_DIR)
BASELINE_TOP_RTL_SRC = $(patsubst $(RTL_DIR)/%,$(BASELINE_TOP_RTL_DIR)/%, \
  $(call block_src,baseline)) $(baseline_MODELS)
BASELINE_TOP_TB_SRC := $(addprefix tests/common/,tb_text_pkg.sv tb_vector_pkg.sv \
  tb_bench_clock.sv) $(addprefix $(BASELINE_TOP_TB_DIR)/, \
  tb_opah_baseline_if.sv tb_opah_baseline_pkg.sv tb_opah_baseline.sv)
# Every checker of the block and their binds, and the RAM wrapper's checker with its bind (both
# the readout buffer's, listed, not copied).
BASELINE_TOP_CHECKERS := $(addprefix tests/baseline/checkers/,opah_baseline_checker.sv \
  opah_baseline_gate_checker.sv opah_baseline_guard_checker.sv opah_baseline_window_checker.sv \
  opah_baseline_binds.sv) \
  tests/readout/checkers/opah_ram_1r1w_checker.sv tests/readout/checkers/opah_ram_1r1w_bind.sv
BASELINE_TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_baseline \
  -o Vtb_opah_baseline $(call block_vlt,baseline) $(BASELINE_TOP_RTL_SRC) \
  $(BASELINE_TOP_CHECKERS) $(BASELINE_TOP_TB_SRC)
BASELINE_TOP_BIN := $(BASELINE_TOP_BUILD)/default/Vtb_opah_baseline
BASELINE_TOP_BIN_REDUCED := $(BASELINE_TOP_BUILD)/reduced/Vtb_opah_baseline
BASELINE_TOP_SEED := 41
BASELINE_TOP_SEED_REDUCED := 42
BASELINE_TOP_RUN_TIMEOUT := 120
# Extra run flags, for instance +checkers_only on a planted fault.
BASELINE_TOP_RUNFLAGS ?=
# The specification's latency beyond the admission line: out_valid G + 3 clocks after in_valid.
BASELINE_TOP_LATENCY_EXTRA := 3

$(BASELINE_TOP_BIN): $(BASELINE_TOP_RTL_SRC) $(call block_vlt,baseline) $(BASELINE_TOP_CHECKERS) \
    $(BASELINE_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(BASELINE_TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(BASELINE_TOP_BIN_REDUCED): $(BASELINE_TOP_RTL_SRC) $(call block_vlt,baseline) \
    $(BASELINE_TOP_CHECKERS) $(BASELINE_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(BASELINE_TOP_VFLAGS) $(addprefix -G,$(baseline_REDUCED)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs every case of one set: $(1) binary, $(2) vector folder, $(3) run folder, $(4) label,
# $(5) seed. A case list that misses a written .vec file, or a case without its .vec or .sum,
# fails; the bench itself requires the .ref exactly for the cases whose summary has a deviation.
define baseline_top_run_set
written=$$(ls $(2)/*.vec 2>/dev/null | wc -l); \
if [ "$$written" -ne $(words $(BASELINE_VECTOR_CASES)) ]; then \
  echo "FAIL $(4): $$written vector files in $(2), $(words $(BASELINE_VECTOR_CASES)) cases listed"; \
  fail=1; \
fi; \
for case in $(BASELINE_VECTOR_CASES); do \
  vec=$(2)/$$case.vec; ref=$(2)/$$case.ref; sum=$(2)/$$case.sum; log=$(3)/$$case.log; \
  if [ ! -f $$vec ] || [ ! -f $$sum ]; then \
    echo "FAIL $(4)/$$case: $$vec or $$sum missing"; fail=1; \
  elif timeout $(BASELINE_TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(5) \
      +vec=$$vec +ref=$$ref +sum=$$sum +case=$$case $(BASELINE_TOP_RUNFLAGS) \
      $(call bench_cov_file,$(subst -,_,$(4))_$$case) > $$log 2>&1 \
      && grep -q "^PASS baseline-top/$$case:" $$log; then \
    sed -n "s|^PASS baseline-top/|PASS $(4)/|p" $$log; \
  else tail -n 15 $$log; echo "FAIL $(4)/$$case: see $$log"; fail=1; fi; \
done
endef

# Figures of one set from its runs' FIGURES lines: $(1) run folder. Prints the runs, cycles,
# samples taken, outputs, dropped, cut, the longest back-to-back run, the samples with a latency,
# the latency beyond G (min, max) and G (min, max).
define baseline_top_figures
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    runs++; cycles += f["cycles"]; taken += f["taken"]; outputs += f["outputs"]; \
    dropped += f["dropped"]; cut += f["cut"]; if (f["run"] + 0 > run) run = f["run"] + 0; \
    if (f["latency_count"] > 0) { lat += f["latency_count"]; \
      if (xmin == "" || f["extra_min"] + 0 < xmin) xmin = f["extra_min"] + 0; \
      if (xmax == "" || f["extra_max"] + 0 > xmax) xmax = f["extra_max"] + 0; \
      if (gmin == "" || f["guard_min"] + 0 < gmin) gmin = f["guard_min"] + 0; \
      if (gmax == "" || f["guard_max"] + 0 > gmax) gmax = f["guard_max"] + 0; } } \
  END { printf "%d %d %d %d %d %d %d %d %s %s %s %s\n", runs, cycles, taken, outputs, dropped, \
    cut, run, lat, (xmin == "" ? "-" : xmin), (xmax == "" ? "-" : xmax), \
    (gmin == "" ? "-" : gmin), (gmax == "" ? "-" : gmax) }'
endef

# The shut cases' recoveries of one set, "<case> bound <cycle>, restored within the band from
# <cycle>, largest abs(out_data) <LSB>, <count> outputs in trigger spans left out", from $(1) run
# folder.
define baseline_top_recoveries
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    if (f["recover_from"] != "none") printf "%s%s bound %s, restored within the band from %s," \
      " largest abs(out_data) %s, %s outputs in trigger spans left out", (n++ ? "; " : ""), \
      f["case"], f["recover_from"], f["settled"], f["largest"], f["excluded"] } \
  END { if (!n) printf "none" }'
endef

# The shut cases that passed without a recovery figure in $(1) run folder (a failed one has
# already failed the set).
define baseline_top_shut_missing
for case in $(BASELINE_SHUT_CASES); do \
  if grep -q "^PASS baseline-top/$$case:" $(1)/$$case.log 2>/dev/null \
      && ! grep -q "^FIGURES case=$$case .* recover_from=[0-9]" $(1)/$$case.log; then \
    printf '%s ' $$case; fi; \
done
endef

# The drift cases' deviations of one set, "<case> <bench> (model <model>)", from $(1) run folder.
define baseline_top_deviations
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    if (f["deviation"] != "none") printf "%s%s %s (model %s)", (n++ ? ", " : ""), f["case"], \
      f["deviation"], f["model_deviation"] } END { if (!n) printf "none" }'
endef

.PHONY: test-baseline-top
test-baseline-top: $(BASELINE_TOP_BIN) $(BASELINE_TOP_BIN_REDUCED) \
    $(BASELINE_VECTORS_DIR)/stamp $(BASELINE_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(BASELINE_TOP_BUILD)/runs $(BASELINE_TOP_BUILD)/runs-reduced
	@rm -f $(BASELINE_TOP_BUILD)/runs/* $(BASELINE_TOP_BUILD)/runs-reduced/*
	@fail=0; \
	$(call baseline_top_run_set,$(BASELINE_TOP_BIN),$(BASELINE_VECTORS_DIR),$(BASELINE_TOP_BUILD)/runs,baseline-top,$(BASELINE_TOP_SEED)); \
	$(call baseline_top_run_set,$(BASELINE_TOP_BIN_REDUCED),$(BASELINE_VECTORS_REDUCED_DIR),$(BASELINE_TOP_BUILD)/runs-reduced,baseline-top-reduced,$(BASELINE_TOP_SEED_REDUCED)); \
	cat $(BASELINE_TOP_BUILD)/runs/*.log $(BASELINE_TOP_BUILD)/runs-reduced/*.log \
	  | awk '/^COVER / { seen = 1; scope = $$2; sub(/^[^.]*\./, "", scope); \
	      gsub(/\.unnamedblk[0-9]+/, "", scope); \
	      name = scope "." $$3; hits[name] += $$4 } \
	    END { if (!seen) { print "no cover counts, the checkers are not bound"; exit 1 } \
	          total = 0; hit = 0; missed = ""; \
	          for (point in hits) { total++; if (hits[point] > 0) hit++; else missed = missed " " point } \
	          printf "%d/%d%s\n", hit, total, (missed == "" ? "" : ", never hit:" missed); \
	          exit (missed != "") }' \
	  > $(BASELINE_TOP_BUILD)/cover.txt \
	  || { echo "FAIL baseline-top: cover points $$(cat $(BASELINE_TOP_BUILD)/cover.txt)"; fail=1; }; \
	read -r runs cycles taken outputs dropped cut run lat xmin xmax gmin gmax \
	  < <($(call baseline_top_figures,$(BASELINE_TOP_BUILD)/runs)); \
	read -r runs_r cycles_r taken_r outputs_r dropped_r cut_r run_r lat_r xmin_r xmax_r gmin_r \
	  gmax_r < <($(call baseline_top_figures,$(BASELINE_TOP_BUILD)/runs-reduced)); \
	for set in "default $$runs $$taken $$outputs $$dropped $$cut $$lat $$xmin $$xmax" \
	    "reduced $$runs_r $$taken_r $$outputs_r $$dropped_r $$cut_r $$lat_r $$xmin_r $$xmax_r"; do \
	  set -- $$set; \
	  if [ "$$2" -ne $(words $(BASELINE_VECTOR_CASES)) ]; then \
	    echo "FAIL baseline-top: $$1 set: $$2 cases passed of $(words $(BASELINE_VECTOR_CASES))"; \
	    fail=1; fi; \
	  if [ "$$4" -eq 0 ] || [ "$$4" -ne $$(($$3 - $$5 - $$6)) ]; then \
	    echo "FAIL baseline-top: $$1 set: $$4 outputs for $$3 samples taken less $$5 dropped" \
	      "by a flush and $$6 cut by a reset or the end"; fail=1; fi; \
	  if [ "$$7" -eq 0 ] || [ "$$8" != $(BASELINE_TOP_LATENCY_EXTRA) ] \
	      || [ "$$9" != $(BASELINE_TOP_LATENCY_EXTRA) ]; then \
	    echo "FAIL baseline-top: $$1 set: latency G + $$8..$$9 over $$7 samples, the" \
	      "specification G + $(BASELINE_TOP_LATENCY_EXTRA)"; fail=1; fi; \
	done; \
	for dir in runs runs-reduced; do \
	  missing=$$($(call baseline_top_shut_missing,$(BASELINE_TOP_BUILD)/$$dir)); \
	  if [ -n "$$missing" ]; then \
	    echo "FAIL baseline-top: $$dir: no recovery figure for $$missing"; fail=1; fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "test-baseline-top: failed" >&2; exit 1; }; \
	tput=$$(awk -v o=$$outputs -v s=$$((taken - dropped - cut)) -v o2=$$outputs_r \
	  -v s2=$$((taken_r - dropped_r - cut_r)) 'BEGIN { printf "%.3f", (o + o2) / (s + s2) }'); \
	echo "PASS baseline-top: $$runs cases at the default set ($$cycles cycles), $$runs_r at the" \
	  "reduced set ($$cycles_r), every output every cycle as the model, the summary's counts as" \
	  "the model's; one sample per clock: $$tput outputs per registered sample ($$outputs +" \
	  "$$outputs_r out_valid for $$taken + $$taken_r samples less $$dropped + $$dropped_r" \
	  "dropped by a flush and $$cut + $$cut_r cut by a reset or the end), longest run of" \
	  "back-to-back outputs $$run and $$run_r clocks; latency out_valid after in_valid = G +" \
	  "$$xmin..$$xmax clocks (default, G $$gmin..$$gmax), G + $$xmin_r..$$xmax_r (reduced, G" \
	  "$$gmin_r..$$gmax_r) over $$lat + $$lat_r samples, the specification PRE_GUARD +" \
	  "$(BASELINE_TOP_LATENCY_EXTRA); largest abs(baseline_value - true baseline) in LSB" \
	  "over the restored samples, default: $$($(call baseline_top_deviations,$(BASELINE_TOP_BUILD)/runs));" \
	  "reduced: $$($(call baseline_top_deviations,$(BASELINE_TOP_BUILD)/runs-reduced));" \
	  "recovery after a shut, every output from the Shut limit's bound on outside the trigger" \
	  "spans restored within the band, default:" \
	  "$$($(call baseline_top_recoveries,$(BASELINE_TOP_BUILD)/runs));" \
	  "reduced: $$($(call baseline_top_recoveries,$(BASELINE_TOP_BUILD)/runs-reduced));" \
	  "cover points hit $$(cat $(BASELINE_TOP_BUILD)/cover.txt)"
