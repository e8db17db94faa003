# Synthesis and layout with OpenROAD-flow-scripts, per block, each in $(BUILD)/flow/<block>/
# outside the tracked files. synth-<b>: Yosys netlist and its timing before placement; pnr-<b>:
# the whole flow and the release checks. `make synth` synthesizes every block; layouts take hours
# and run one block at a time (`make pnr-<b>`).
flow_work = $(abspath $(BUILD))/flow/$(1)
FLOW_REPORT_SCRIPT = $(abspath flow/report.tcl)
# Extraction rules: the kit's nominal OpenRCX rules for sky130A. The platform's configuration,
# which the flow reads after a block's config.mk, sets RCX_RULES unconditionally to its own file
# (another library's), so the rules go on the flow's command line, which no makefile assignment
# overrides; flow/report.tcl prints the file the extraction used and fails on any other.
OPAH_RCX_RULES = $(PDK_ROOT)/sky130A/libs.tech/openlane/rules.openrcx.sky130A.nom.calibre
flow_make = $(MAKE) --no-print-directory -C $(call flow_work,$(1)) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath flow/$(1)/config.mk) WORK_HOME=$(call flow_work,$(1)) \
  RCX_RULES=$(OPAH_RCX_RULES) OPAH_RCX_RULES=$(OPAH_RCX_RULES)
# One OpenROAD run of flow/report.tcl in the flow's own environment (corners, results folders) for
# block $(1) at stage $(2); a block's flow/<b>/report_paths.tcl, if present, adds the paths that
# block reports on their own. The report's last line is its verdict; a report that was not
# written is a failure.
flow_report = work=$(call flow_work,$(1)); rm -f $$work/$(2)_report.txt; \
  OPAH_REPORT_STAGE=$(2) OPAH_REPORT_FILE=$$work/$(2)_report.txt \
  OPAH_REPORT_PATHS=$(wildcard $(abspath flow/$(1)/report_paths.tcl)) \
  $(call flow_make,$(1)) run RUN_SCRIPT=$(FLOW_REPORT_SCRIPT) RUN_LOG_NAME_STEM=opah_$(2)_report \
  >$$work/$(2)_report.log 2>&1 || { tail -20 $$work/$(2)_report.log; exit 1; }; \
  cat $$work/$(2)_report.txt; \
  tail -1 $$work/$(2)_report.txt | grep -qx 'verdict: pass'

FLOW_BLOCKS = $(foreach block,$(BLOCKS),$(if $(wildcard flow/$(block)/config.mk),$(block)))

.PHONY: flow-check $(addprefix synth-,$(BLOCKS)) $(addprefix pnr-,$(BLOCKS))
flow-check:
	@[ -n "$${FLOW_HOME:-}" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  || { echo "error: FLOW_HOME does not name an OpenROAD-flow-scripts flow folder" >&2; exit 1; }
	@[ -n "$${PDK_ROOT:-}" ] && [ -d "$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib" ] \
	  || { echo "error: PDK_ROOT does not hold sky130A" >&2; exit 1; }
	@$(call require,$(YOSYS))
	@$(call require,openroad)

# A block built with the SRAM macro (its <b>_MODELS holds the macro's simulation model) gets the
# macro's LEF written into its work folder before the flow reads its settings (flow/sram_macro.mk).
flow_prepare = mkdir -p $(call flow_work,$(1)) \
  $(if $(filter %/sram_1rw1r_32_256_8_sky130.sv,$($(1)_MODELS)), \
    && bash flow/sram_prepare.sh $(call flow_work,$(1)))

$(addprefix synth-,$(BLOCKS)): synth-%: flow-check
	@[ -f flow/$*/config.mk ] || { echo "error: flow/$*/config.mk missing" >&2; exit 1; }
	@$(call flow_prepare,$*)
	$(call flow_make,$*) synth
	@$(call flow_report,$*,synth)

$(addprefix pnr-,$(BLOCKS)): pnr-%: flow-check
	@[ -f flow/$*/config.mk ] || { echo "error: flow/$*/config.mk missing" >&2; exit 1; }
	@$(call flow_prepare,$*)
	$(call flow_make,$*) finish
	@$(call flow_report,$*,final)

# Every block's synthesis, one after another; a block without flow settings fails.
synth:
	@fail=0; for block in $(BLOCKS); do \
	  $(MAKE) --no-print-directory synth-$$block || fail=1; done; [ $$fail -eq 0 ]

pnr:
	@echo "make pnr-<block>: a layout takes hours and runs one block at a time ($(BLOCKS))" >&2; \
	  exit 1
