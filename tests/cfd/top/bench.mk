# test-cfd-top: the top-level bench of opah_cfd on every case of the reference model's vectors
# (tests/cfd/model/bench.mk), one build at the default parameters and one at the reduced set,
# every CFD checker bound. Each case compares every output every cycle and the event and miss
# counts against the model; the PASS line sums the targets over the cases and fails when one is
# missed: every sample judged one a clock, cfd_trig 3 clocks after its crossing sample on the pins,
# the time event FINE_W clocks after cfd_trig, time_fine within 1 LSB of the float64
# interpolation the bench computes from the samples on the pins, the walk of the walk cases at the
# default set within the specification's 0.05 sample, and every cover point hit.
CFD_TOP_BUILD ?= $(BUILD)/cfd-top
CFD_TOP_TB_DIR := tests/cfd/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own
# CFD_TOP_BUILD).
CFD_TOP_RTL_DIR ?= $(RTL_DIR)
CFD_TOP_RTL_SRC = $(patsubst $(RTL_DIR)/%,$(CFD_TOP_RTL_DIR)/%,$(call block_src,cfd)) \
  $(cfd_MODELS)
CFD_TOP_TB_SRC := $(addprefix tests/common/,tb_text_pkg.sv tb_vector_pkg.sv \
  tb_bench_clock.sv) $(addprefix $(CFD_TOP_TB_DIR)/, \
  tb_opah_cfd_if.sv tb_opah_cfd_pkg.sv tb_opah_cfd.sv)
# Every checker of the block and their bind: the top's, the arming unit's and the divider's.
CFD_TOP_CHECKERS := $(addprefix tests/cfd/checkers/,opah_cfd_checker.sv \
  opah_cfd_arming_checker.sv opah_cfd_divider_checker.sv opah_cfd_binds.sv)
CFD_TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_cfd -o Vtb_opah_cfd \
  $(call block_vlt,cfd) $(CFD_TOP_RTL_SRC) $(CFD_TOP_CHECKERS) $(CFD_TOP_TB_SRC)
CFD_TOP_BIN := $(CFD_TOP_BUILD)/default/Vtb_opah_cfd
CFD_TOP_BIN_REDUCED := $(CFD_TOP_BUILD)/reduced/Vtb_opah_cfd
CFD_TOP_SEED := 31
CFD_TOP_SEED_REDUCED := 32
CFD_TOP_RUN_TIMEOUT := 120
# Extra run flags, for instance +checkers_only on a planted fault.
CFD_TOP_RUNFLAGS ?=

$(CFD_TOP_BIN): $(CFD_TOP_RTL_SRC) $(call block_vlt,cfd) $(CFD_TOP_CHECKERS) $(CFD_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(CFD_TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(CFD_TOP_BIN_REDUCED): $(CFD_TOP_RTL_SRC) $(call block_vlt,cfd) $(CFD_TOP_CHECKERS) \
    $(CFD_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(CFD_TOP_VFLAGS) $(addprefix -G,$(cfd_REDUCED)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs every case of one set: $(1) binary, $(2) vector folder, $(3) run folder, $(4) label,
# $(5) seed. A case list that misses a written .vec file, or a .vec without its summary or its
# event reference, fails.
define cfd_top_run_set
written=$$(ls $(2)/*.vec 2>/dev/null | wc -l); \
if [ "$$written" -ne $(words $(CFD_VECTOR_CASES)) ]; then \
  echo "FAIL $(4): $$written vector files in $(2), $(words $(CFD_VECTOR_CASES)) cases listed"; \
  fail=1; \
fi; \
for case in $(CFD_VECTOR_CASES); do \
  vec=$(2)/$$case.vec; sum=$(2)/$$case.sum; ref=$(2)/$$case.ref; log=$(3)/$$case.log; \
  if [ ! -f $$vec ] || [ ! -f $$sum ] || [ ! -f $$ref ]; then \
    echo "FAIL $(4)/$$case: $$vec, $$sum or $$ref missing"; fail=1; \
  elif timeout $(CFD_TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(5) \
      +vec=$$vec +sum=$$sum +ref=$$ref +case=$$case $(CFD_TOP_RUNFLAGS) \
      $(call bench_cov_file,$(subst -,_,$(4))_$$case) > $$log 2>&1 \
      && grep -q "^PASS cfd-top/$$case:" $$log; then \
    sed -n "s|^PASS cfd-top/|PASS $(4)/|p" $$log; \
  else tail -n 15 $$log; echo "FAIL $(4)/$$case: see $$log"; fail=1; fi; \
done
endef

# Figures of one set from its runs' FIGURES lines: $(1) run folder. Prints the runs, samples
# judged, the longest run of judged clocks, cfd_trig, events, misses, measured events, the
# latency ranges, the fine-time error range and its largest magnitude, the largest difference of
# the bench's float64 reference from the model's and the closest crossings.
define cfd_top_figures
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    runs++; judged += f["judged"]; if (f["run"] + 0 > run) run = f["run"] + 0; \
    trigs += f["trigs"]; events += f["events"]; misses += f["misses"]; \
    if (f["measured"] > 0) { \
      measured += f["measured"]; \
      if (tmin == "" || f["trig_min"] + 0 < tmin) tmin = f["trig_min"] + 0; \
      if (tmax == "" || f["trig_max"] + 0 > tmax) tmax = f["trig_max"] + 0; \
      if (emin == "" || f["time_min"] + 0 < emin) emin = f["time_min"] + 0; \
      if (emax == "" || f["time_max"] + 0 > emax) emax = f["time_max"] + 0; \
      if (rmin == "" || f["err_min"] + 0 < rmin) rmin = f["err_min"] + 0; \
      if (rmax == "" || f["err_max"] + 0 > rmax) rmax = f["err_max"] + 0; \
      if (f["err_abs"] + 0 > eabs) eabs = f["err_abs"] + 0; \
      if (f["ref_diff"] + 0 > rdiff) rdiff = f["ref_diff"] + 0; } \
    if (f["closest"] + 0 > 0 && (near == "" || f["closest"] + 0 < near)) near = f["closest"] + 0; } \
  END { printf "%d %d %d %d %d %d %d %s %s %s %s %s %s %.6f %.3e %s\n", runs, judged, run, \
    trigs, events, misses, measured, (tmin == "" ? "-" : tmin), (tmax == "" ? "-" : tmax), \
    (emin == "" ? "-" : emin), (emax == "" ? "-" : emax), \
    (rmin == "" ? "-" : sprintf("%.6f", rmin)), (rmax == "" ? "-" : sprintf("%.6f", rmax)), \
    eabs, rdiff, (near == "" ? "-" : near) }'
endef

# The walk and the phase jitter (rms) of one case from its log: $(1) log.
cfd_top_walk = sed -n 's/^FIGURES .* walk=\([^ ]*\).*/\1/p' $(1)
cfd_top_jitter = sed -n 's/^FIGURES .* jitter_rms=\([^ ]*\).*/\1/p' $(1)

.PHONY: test-cfd-top
test-cfd-top: $(CFD_TOP_BIN) $(CFD_TOP_BIN_REDUCED) $(CFD_VECTORS_DIR)/stamp \
    $(CFD_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(CFD_TOP_BUILD)/runs $(CFD_TOP_BUILD)/runs-reduced
	@rm -f $(CFD_TOP_BUILD)/runs/* $(CFD_TOP_BUILD)/runs-reduced/*
	@fail=0; \
	$(call cfd_top_run_set,$(CFD_TOP_BIN),$(CFD_VECTORS_DIR),$(CFD_TOP_BUILD)/runs,cfd-top,$(CFD_TOP_SEED)); \
	$(call cfd_top_run_set,$(CFD_TOP_BIN_REDUCED),$(CFD_VECTORS_REDUCED_DIR),$(CFD_TOP_BUILD)/runs-reduced,cfd-top-reduced,$(CFD_TOP_SEED_REDUCED)); \
	cat $(CFD_TOP_BUILD)/runs/*.log $(CFD_TOP_BUILD)/runs-reduced/*.log \
	  | awk '/^COVER / { seen = 1; name = $$2 "." $$3; hits[name] += $$4 } \
	    END { if (!seen) { print "FAIL cfd-top: no cover counts, the checkers are not bound"; exit 1 } \
	          total = 0; hit = 0; missed = ""; \
	          for (point in hits) { total++; if (hits[point] > 0) hit++; else missed = missed " " point } \
	          printf "%d/%d%s\n", hit, total, (missed == "" ? "" : ", never hit:" missed); \
	          exit (missed != "") }' \
	  > $(CFD_TOP_BUILD)/cover.txt \
	  || { echo "FAIL cfd-top: cover points $$(cat $(CFD_TOP_BUILD)/cover.txt)"; fail=1; }; \
	read -r runs judged run trigs events misses measured tmin tmax emin emax rmin rmax eabs rdiff \
	  close < <($(call cfd_top_figures,$(CFD_TOP_BUILD)/runs)); \
	read -r runs_r judged_r run_r trigs_r events_r misses_r measured_r tmin_r tmax_r emin_r \
	  emax_r rmin_r rmax_r eabs_r rdiff_r close_r \
	  < <($(call cfd_top_figures,$(CFD_TOP_BUILD)/runs-reduced)); \
	for set in "default $$measured $$tmin $$tmax $$emin $$emax $$eabs $(CFD_TOP_FINE_W)" \
	    "reduced $$measured_r $$tmin_r $$tmax_r $$emin_r $$emax_r $$eabs_r $(CFD_TOP_FINE_W_REDUCED)"; do \
	  set -- $$set; \
	  if [ "$$2" -eq 0 ]; then \
	    echo "FAIL cfd-top: no time event measured at the $$1 set"; fail=1; continue; \
	  fi; \
	  if [ "$$3" != 3 ] || [ "$$4" != 3 ]; then \
	    echo "FAIL cfd-top: $$1 set: cfd_trig latency $$3..$$4 clocks, the specification 3"; fail=1; \
	  fi; \
	  if [ "$$5" != "$$8" ] || [ "$$6" != "$$8" ]; then \
	    echo "FAIL cfd-top: $$1 set: time event latency $$5..$$6 clocks, the specification" \
	      "FINE_W = $$8"; fail=1; \
	  fi; \
	  awk -v e="$$7" 'BEGIN { exit !(e <= 1.0) }' \
	    || { echo "FAIL cfd-top: $$1 set: fine-time error up to $$7 LSB (target 1)"; fail=1; }; \
	done; \
	walks=""; \
	for case in $(CFD_WALK_CASES); do \
	  walk=$$($(call cfd_top_walk,$(CFD_TOP_BUILD)/runs/$$case.log)); \
	  walk_r=$$($(call cfd_top_walk,$(CFD_TOP_BUILD)/runs-reduced/$$case.log)); \
	  if [ -z "$$walk" ] || [ "$$walk" = none ] \
	      || ! awk -v w="$$walk" 'BEGIN { exit !(w <= $(CFD_WALK_MAX)) }'; then \
	    echo "FAIL cfd-top: walk '$$walk' sample in $$case at the default set (target" \
	      "$(CFD_WALK_MAX))"; fail=1; \
	  fi; \
	  jitter=$$($(call cfd_top_jitter,$(CFD_TOP_BUILD)/runs/$$case.log)); \
	  walks="$$walks $$case $${walk:-none}, jitter $${jitter:-none} rms (reduced $${walk_r:-none});"; \
	done; \
	[ $$fail -eq 0 ] || { echo "test-cfd-top: failed" >&2; exit 1; }; \
	echo "PASS cfd-top: $$runs cases at the default set, $$runs_r at the reduced set, every" \
	  "output every cycle as the model; one sample per clock: $$judged + $$judged_r samples" \
	  "judged in s2 two clocks after their pins, each in its own clock (longest run $$run and" \
	  "$$run_r clocks), closest crossings $$close and $$close_r clocks apart; every cfd_trig with its" \
	  "time event but the $$((trigs - events)) + $$((trigs_r - events_r)) a reset cut; cfd_trig latency $$tmin..$$tmax (default), $$tmin_r..$$tmax_r (reduced) clocks after" \
	  "the crossing sample on the pins (spec 3, at most 3) and time event latency $$emin..$$emax," \
	  "$$emin_r..$$emax_r clocks after cfd_trig (spec FINE_W = $(CFD_TOP_FINE_W)," \
	  "$(CFD_TOP_FINE_W_REDUCED)) over $$measured + $$measured_r events; largest |time_fine -" \
	  "float64 interpolation| $$eabs (default), $$eabs_r (reduced) LSB, signed $$rmin..$$rmax and" \
	  "$$rmin_r..$$rmax_r (target <= 1 LSB; float64 interpolation computed in the bench from the" \
	  "samples on the pins, within $$rdiff and $$rdiff_r of the model's reference); walk over 1:20" \
	  "(sample, target <= $(CFD_WALK_MAX) at the default set):$$walks cfd_trig $$trigs + $$trigs_r," \
	  "time events $$events + $$events_r, misses $$misses + $$misses_r (each as the model); cover" \
	  "points hit $$(cat $(CFD_TOP_BUILD)/cover.txt)"

# FINE_W of the two builds, for the time event latency: the specification's default and
# cfd_REDUCED's.
CFD_TOP_FINE_W := 10
CFD_TOP_FINE_W_REDUCED = $(patsubst FINE_W=%,%,$(filter FINE_W=%,$(cfd_REDUCED)))
