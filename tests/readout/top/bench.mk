# test-readout-top: the top-level bench of opah_readout on every case of the reference model's
# vectors (tests/readout/model/bench.mk), one build at the default parameters (the ring in four
# macro tiles, simulated by the project's macro model) and one at the reduced set (flops), every
# readout checker bound. Each case compares every output every cycle and the sample accounting and
# event counts against the model; the PASS line sums the readout rate, the trigger-to-header
# latency and the event counts over the cases and fails when a target is missed.
READOUT_TOP_BUILD ?= $(BUILD)/readout-top
READOUT_TOP_TB_DIR := tests/readout/top
# The RTL folder compiled; a copy with a planted fault can be put in its place (with its own
# READOUT_TOP_BUILD).
READOUT_TOP_RTL_DIR ?= $(RTL_DIR)
READOUT_TOP_RTL_SRC = $(patsubst $(RTL_DIR)/%,$(READOUT_TOP_RTL_DIR)/%,$(call block_src,readout)) \
  $(readout_MODELS)
READOUT_TOP_TB_SRC := $(addprefix tests/common/,tb_text_pkg.sv tb_vector_pkg.sv \
  tb_bench_clock.sv) $(addprefix $(READOUT_TOP_TB_DIR)/, \
  tb_opah_readout_pkg.sv tb_opah_readout_if.sv tb_opah_readout.sv)
# Every checker of the block and its bind: the top's, the writer's, the descriptor FIFO's, the
# sequencer's and the RAM wrapper's.
READOUT_TOP_CHECKERS := $(addprefix tests/readout/checkers/,opah_readout_checker.sv \
  opah_readout_writer_checker.sv opah_readout_desc_fifo_checker.sv \
  opah_readout_sequencer_checker.sv opah_readout_binds.sv opah_ram_1r1w_checker.sv \
  opah_ram_1r1w_bind.sv)
READOUT_TOP_VFLAGS = $(BENCH_VFLAGS) --timescale 1ns/1ps --top-module tb_opah_readout \
  -o Vtb_opah_readout $(call block_vlt,readout) $(READOUT_TOP_RTL_SRC) $(READOUT_TOP_CHECKERS) \
  $(READOUT_TOP_TB_SRC)
READOUT_TOP_BIN := $(READOUT_TOP_BUILD)/default/Vtb_opah_readout
READOUT_TOP_BIN_REDUCED := $(READOUT_TOP_BUILD)/reduced/Vtb_opah_readout
READOUT_TOP_SEED := 11
READOUT_TOP_SEED_REDUCED := 12
READOUT_TOP_RUN_TIMEOUT := 60

$(READOUT_TOP_BIN): $(READOUT_TOP_RTL_SRC) $(call block_vlt,readout) $(READOUT_TOP_CHECKERS) \
    $(READOUT_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(READOUT_TOP_VFLAGS) -Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { tail -n 40 $(@D)/build.log; exit 1; }

$(READOUT_TOP_BIN_REDUCED): $(READOUT_TOP_RTL_SRC) $(call block_vlt,readout) \
    $(READOUT_TOP_CHECKERS) $(READOUT_TOP_TB_SRC)
	@$(call require,$(VERILATOR))
	@mkdir -p $(@D)
	$(VERILATOR) $(READOUT_TOP_VFLAGS) $(addprefix -G,$(readout_REDUCED)) -Mdir $(@D) \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Runs every case of one set: $(1) binary, $(2) vector folder, $(3) run folder, $(4) label,
# $(5) seed. A case list that misses a written .vec file, or a .vec without its summary, fails.
define readout_top_run_set
written=$$(ls $(2)/*.vec 2>/dev/null | wc -l); \
if [ "$$written" -ne $(words $(READOUT_VECTOR_CASES)) ]; then \
  echo "FAIL $(4): $$written vector files in $(2), $(words $(READOUT_VECTOR_CASES)) cases listed"; \
  fail=1; \
fi; \
for case in $(READOUT_VECTOR_CASES); do \
  vec=$(2)/$$case.vec; sum=$(2)/$$case.sum; log=$(3)/$$case.log; \
  if [ ! -f $$vec ] || [ ! -f $$sum ]; then echo "FAIL $(4)/$$case: $$vec or $$sum missing"; fail=1; \
  elif timeout $(READOUT_TOP_RUN_TIMEOUT) $(1) $(BENCH_RUNFLAGS) +verilator+seed+$(5) \
      +vec=$$vec +sum=$$sum +case=$$case $(call bench_cov_file,$(subst -,_,$(4))_$$case) \
      > $$log 2>&1 && grep -q "^PASS readout-top/$$case:" $$log; then \
    sed -n "s|^PASS readout-top/|PASS $(4)/|p" $$log; \
  else tail -n 15 $$log; echo "FAIL $(4)/$$case: see $$log"; fail=1; fi; \
done
endef

# Figures of one set from its runs' FIGURES lines: rate, latency and event totals.
define readout_top_figures
cat $(1)/*.log | awk '/^FIGURES / { \
    for (i = 2; i <= NF; i++) { split($$i, kv, "="); f[kv[1]] = kv[2] } \
    words += f["rate_words"]; clocks += f["rate_clocks"]; samples += f["rate_samples"]; \
    even_samples += f["even_samples"]; even_clocks += f["even_clocks"]; \
    read += f["read"]; taken += f["words"]; dropped += f["dropped"]; runs++; \
    if (f["latency_count"] > 0) { \
      lat += f["latency_count"]; \
      if (lmin == "" || f["latency_min"] + 0 < lmin) lmin = f["latency_min"] + 0; \
      if (lmax == "" || f["latency_max"] + 0 > lmax) lmax = f["latency_max"] + 0; \
      if (omin == "" || f["offset_min"] + 0 < omin) omin = f["offset_min"] + 0; \
      if (omax == "" || f["offset_max"] + 0 > omax) omax = f["offset_max"] + 0; } } \
  END { printf "%d %d %d %d %d %d %d %d %d %s %s %s %s %d\n", runs, words, clocks, samples, \
    even_samples, even_clocks, read, taken, dropped, \
    (lmin == "" ? "-" : lmin), (lmax == "" ? "-" : lmax), (omin == "" ? "-" : omin), \
    (omax == "" ? "-" : omax), lat }'
endef

.PHONY: test-readout-top
test-readout-top: $(READOUT_TOP_BIN) $(READOUT_TOP_BIN_REDUCED) $(READOUT_VECTORS_DIR)/stamp \
    $(READOUT_VECTORS_REDUCED_DIR)/stamp
	@mkdir -p $(READOUT_TOP_BUILD)/runs $(READOUT_TOP_BUILD)/runs-reduced
	@rm -f $(READOUT_TOP_BUILD)/runs/* $(READOUT_TOP_BUILD)/runs-reduced/*
	@fail=0; \
	$(call readout_top_run_set,$(READOUT_TOP_BIN),$(READOUT_VECTORS_DIR),$(READOUT_TOP_BUILD)/runs,readout-top,$(READOUT_TOP_SEED)); \
	$(call readout_top_run_set,$(READOUT_TOP_BIN_REDUCED),$(READOUT_VECTORS_REDUCED_DIR),$(READOUT_TOP_BUILD)/runs-reduced,readout-top-reduced,$(READOUT_TOP_SEED_REDUCED)); \
	cat $(READOUT_TOP_BUILD)/runs/*.log $(READOUT_TOP_BUILD)/runs-reduced/*.log \
	  | awk '/^COVER / { seen = 1; name = $$2 "." $$3; hits[name] += $$4 } \
	    END { if (!seen) { print "FAIL readout-top: no cover counts, the checkers are not bound"; exit 1 } \
	          total = 0; hit = 0; missed = ""; \
	          for (point in hits) { total++; if (hits[point] > 0) hit++; else missed = missed " " point } \
	          printf "%d/%d%s\n", hit, total, (missed == "" ? "" : ", never hit:" missed); \
	          exit (missed != "") }' \
	  > $(READOUT_TOP_BUILD)/cover.txt \
	  || { echo "FAIL readout-top: cover points $$(cat $(READOUT_TOP_BUILD)/cover.txt)"; fail=1; }; \
	read -r runs words clocks samples even_samples even_clocks read taken dropped \
	  lmin lmax omin omax lat < <($(call readout_top_figures,$(READOUT_TOP_BUILD)/runs)); \
	read -r runs_r words_r clocks_r samples_r even_samples_r even_clocks_r read_r taken_r \
	  dropped_r lmin_r lmax_r omin_r omax_r lat_r \
	  < <($(call readout_top_figures,$(READOUT_TOP_BUILD)/runs-reduced)); \
	for set in "default $$words $$clocks $$even_samples $$even_clocks $$lat $$omin $$omax" \
	    "reduced $$words_r $$clocks_r $$even_samples_r $$even_clocks_r $$lat_r $$omin_r $$omax_r"; do \
	  set -- $$set; \
	  if [ "$$3" -eq 0 ] || [ "$$5" -eq 0 ]; then \
	    echo "FAIL readout-top: readout rate not measured at the $$1 set"; fail=1; \
	  elif [ "$$2" -lt "$$3" ] || [ $$(( $$4 < 2 * $$5 )) -eq 1 ]; then \
	    echo "FAIL readout-top: $$1 set: $$2 sample words in $$3 clocks, $$4 samples of" \
	      "even-length events in $$5 clocks: below two samples a clock"; fail=1; \
	  fi; \
	  if [ "$$6" -eq 0 ]; then \
	    echo "FAIL readout-top: no isolated trigger measured at the $$1 set"; fail=1; \
	  elif [ "$$7" != 4 ] || [ "$$8" != 4 ]; then \
	    echo "FAIL readout-top: $$1 set: latency POST + $$7..$$8, the specification POST + 4"; \
	    fail=1; \
	  fi; \
	done; \
	[ $$fail -eq 0 ] || { echo "test-readout-top: failed" >&2; exit 1; }; \
	rate=$$(awk -v s=$$even_samples -v c=$$even_clocks 'BEGIN { printf "%.3f", s / c }'); \
	rate_r=$$(awk -v s=$$even_samples_r -v c=$$even_clocks_r 'BEGIN { printf "%.3f", s / c }'); \
	wrate=$$(awk -v w=$$words -v c=$$clocks -v w2=$$words_r -v c2=$$clocks_r \
	  'BEGIN { printf "%.3f", (w + w2) / (c + c2) }'); \
	echo "PASS readout-top: $$runs cases at the default set, $$runs_r at the reduced set, every" \
	  "output every cycle as the model, every valid sample written, lost or flushed as the model" \
	  "counts it; readout rate with out_ready high $$rate samples/clock (default) and $$rate_r" \
	  "(reduced) on the sample words of even-length events, $$wrate sample words/clock over all" \
	  "(target >= 2 samples a clock); latency trigger to header $$lmin..$$lmax clocks (default)," \
	  "$$lmin_r..$$lmax_r (reduced) = POST + $$omin..$$omax and POST + $$omin_r..$$omax_r over" \
	  "$$lat and $$lat_r isolated triggers (spec POST + 4);" \
	  "events read $$read + $$read_r, words $$taken + $$taken_r," \
	  "dropped $$dropped + $$dropped_r (each as the model); cover points hit $$(cat $(READOUT_TOP_BUILD)/cover.txt)"
