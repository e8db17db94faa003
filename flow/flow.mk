# Synthesis and layout with OpenROAD-flow-scripts, run in $(BUILD)/flow outside the tracked files.
# synth: Yosys netlist and its timing before placement; pnr: the whole flow and the release checks.
FLOW_WORK = $(abspath $(BUILD))/flow
FLOW_CONFIG = $(abspath flow/shaper/config.mk)
FLOW_REPORT_SCRIPT = $(abspath flow/report.tcl)
FLOW_MAKE = $(MAKE) --no-print-directory -C $(FLOW_WORK) -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(FLOW_CONFIG) WORK_HOME=$(FLOW_WORK)
# One OpenROAD run of flow/report.tcl in the flow's own environment (corners, results folders);
# the report's last line is its verdict, and a report that was not written is a failure.
flow_report = rm -f $(FLOW_WORK)/$(1)_report.txt; \
  OPAH_REPORT_STAGE=$(1) OPAH_REPORT_FILE=$(FLOW_WORK)/$(1)_report.txt \
  $(FLOW_MAKE) run RUN_SCRIPT=$(FLOW_REPORT_SCRIPT) RUN_LOG_NAME_STEM=opah_$(1)_report \
  >$(FLOW_WORK)/$(1)_report.log 2>&1 || { tail -20 $(FLOW_WORK)/$(1)_report.log; exit 1; }; \
  cat $(FLOW_WORK)/$(1)_report.txt; \
  tail -1 $(FLOW_WORK)/$(1)_report.txt | grep -qx 'verdict: pass'

.PHONY: flow-check
flow-check:
	@[ -n "$${FLOW_HOME:-}" ] && [ -f "$(FLOW_HOME)/Makefile" ] \
	  || { echo "error: FLOW_HOME does not name an OpenROAD-flow-scripts flow folder" >&2; exit 1; }
	@[ -n "$${PDK_ROOT:-}" ] && [ -d "$(PDK_ROOT)/sky130A/libs.ref/sky130_fd_sc_hd/lib" ] \
	  || { echo "error: PDK_ROOT does not hold sky130A" >&2; exit 1; }
	@$(call require,$(YOSYS))
	@$(call require,openroad)
	@mkdir -p $(FLOW_WORK)

synth: flow-check
	$(FLOW_MAKE) synth
	@$(call flow_report,synth)

pnr: flow-check
	$(FLOW_MAKE) finish
	@$(call flow_report,final)
