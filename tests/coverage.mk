# make coverage: every bench rebuilt with Verilator line and user coverage and run, each run into
# its own data file; the runs merged with verilator_coverage, line and branch coverage of rtl/*.sv shown
# per file and in total, and the test plan's cover points counted. Fails below the specification's
# 90% of lines or branches, on a cover point never hit, a missing data file or a failing bench.
COV_BUILD := $(BUILD)/coverage
COV_BENCH_BUILD := $(COV_BUILD)/benches
COV_DAT_DIR := $(COV_BUILD)/dat
COV_MERGED := $(COV_BUILD)/merged.dat
COV_INFO := $(COV_BUILD)/merged.info
COV_REPORT := $(COV_BUILD)/report.txt
COV_EXCLUSIONS := tests/shaper/coverage_exclusions.txt
VERILATOR_COVERAGE ?= verilator_coverage
# The specification's figure, in percent, for lines and for branches alike.
COV_TARGET := 90
# Per instance, so every section of a cascade keeps its own counts of the same cover property.
COV_VFLAGS := --coverage-line --coverage-user --coverage-per-instance
# Make jobs of each of the two bench groups below; every Verilator build also runs $(JOBS) jobs.
COV_JOBS := 4
# The makefile that included this one, so the bench runs see the same targets.
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# Empty in ordinary runs; in the coverage runs each bench run writes its own data file.
bench_cov_file = $(if $(COVERAGE_DAT_DIR),+verilator+coverage+file+$(COVERAGE_DAT_DIR)/$(1).dat)

# The test plan's cover points that no bound checker has: bound into every bench that compiles the
# whole RTL. The arithmetic and biquad benches compile only their units and run without them.
COV_PLAN_SRC := $(addprefix tests/shaper/checkers/,opah_loader_cover.sv opah_disc_cover.sv \
  opah_sticky_cover.sv opah_plan_cover_binds.sv)
COV_UNIT_BENCHES := test-arith test-biquad
COV_RTL_BENCHES := test-loader test-disc test-stages test-top

# One data file per bench run; each must exist after the runs, and every bench must have one.
COV_RUN_GROUPS := arith biquad_ loader_ disc_ stages_ top_ top-reduced_
cov_config_runs = $(foreach config,$(2),$(1)_$(firstword $(subst :, ,$(config))))
COV_RUNS = arith $(addprefix biquad_,$(BIQUAD_FORMS)) \
  $(call cov_config_runs,loader,$(LOADER_CONFIGS)) $(call cov_config_runs,disc,$(DISC_CONFIGS)) \
  $(call cov_config_runs,stages,$(STAGES_CONFIGS)) $(addprefix top_,$(TOP_CASES)) \
  $(addprefix top-reduced_,$(TOP_REDUCED_CASES))

# The test plan's cover points (doc/shaper.rst, Verification plan): name, scope, cover property.
# Scope "each": the property must be hit in every instance that any bench binds it to (every
# section of every cascade and every unit bench); "any": in at least one instance.
COV_PLAN_POINTS := \
  swap_on_valid_slot:each:c_swap_on_valid \
  swap_on_empty_slot:each:c_swap_on_empty \
  clamp_high:each:c_clamp_high \
  clamp_low:each:c_clamp_low \
  load_refused:any:c_load_refused \
  commit_refused:any:c_commit_refused \
  commit_count_zero:any:c_commit_count_zero \
  commit_count_one_short:any:c_commit_count_one_short \
  commit_count_one_long:any:c_commit_count_one_long \
  commit_count_far_too_many:any:c_commit_far_too_many \
  commit_frame_marked_bad:any:c_commit_marked_bad \
  trigger_fired:any:c_trigger_fired \
  trigger_rearmed:any:c_trigger_rearmed \
  trigger_suppressed_disarmed:any:c_trigger_suppressed \
  flush_with_swap_in_flight:any:c_flush_swap \
  status_clear_racing_set:each:c_clear_races_set

# Reads the exclusions, the RTL sources, the merged lcov file and the merged data file, in that
# order. Lines: the lcov DA records of rtl/*.sv (a source line with any coverage point). Branches:
# every arm point, of Verilator's branch type (if/else, ?:) or a line point on an if, else-if, else
# or case arm, counted once per source position over all instances and runs.
define COV_REPORT_AWK
function percent(hit, total) { return total ? 100.0 * hit / total : 0 }
function figure(hit, total) {
  if (!total) return sprintf("%17s", "none")
  return sprintf("%5d/%-5d %5.1f%%", hit, total, percent(hit, total))
}
BEGIN { nexcl = 0; bad = 0 }
FILENAME == exclusions {
  if ($$0 ~ /^[ \t]*(#|$$)/) next
  nfield = split($$0, field, / \| /)
  if (nfield != 4 || field[4] ~ /^[ \t]*$$/) {
    printf "coverage: %s line %d is not file | first | last | reason: %s\n", exclusions, FNR, $$0
    bad = 1; next
  }
  nexcl++; excl_file[nexcl] = field[1]; excl_first[nexcl] = field[2]; excl_last[nexcl] = field[3]
  excl_reason[nexcl] = field[4]
  next
}
FILENAME ~ /^rtl\/.*\.sv$$/ {
  if (FNR == 1) {
    nrtl++; rtl_file[nrtl] = FILENAME; rtl_seen[FILENAME] = 1
    for (i = 1; i <= nexcl; i++) in_range[i] = 0
  }
  for (i = 1; i <= nexcl; i++) {
    if (excl_file[i] != FILENAME) continue
    if (!in_range[i] && index($$0, excl_first[i])) in_range[i] = 1
    if (in_range[i]) {
      excluded[FILENAME ":" FNR] = i; excl_lines[i]++
      if (index($$0, excl_last[i])) in_range[i] = 0
    }
  }
  next
}
FILENAME == info {
  if ($$0 ~ /^SF:/) { source = substr($$0, 4); keep = (source in rtl_seen) }
  else if (keep && $$0 ~ /^DA:/) {
    split(substr($$0, 4), da, ",")
    key = source ":" da[1]
    if (key in line_seen) next
    line_seen[key] = 1
    if (key in excluded) { excl_points[excluded[key]]++; next }
    lines_total[source]++
    if (da[2] + 0 > 0) lines_hit[source]++
    else missed_line[source] = missed_line[source] " " da[1]
  }
  next
}
/^C '/ {
  count = $$0; sub(/^.*' /, "", count)
  body = $$0; sub(/^C '/, "", body); sub(/' [0-9]+$$/, "", body)
  nattr = split(body, pair, "\001")
  delete attr
  for (i = 1; i <= nattr; i++) {
    cut = index(pair[i], "\002")
    if (cut) attr[substr(pair[i], 1, cut - 1)] = substr(pair[i], cut + 1)
  }
  if (attr["t"] == "user") {
    point = attr["o"]; instance = attr["h"]
    user_hits[point] += count
    if (!((point SUBSEP instance) in user_instance)) {
      user_instance[point SUBSEP instance] = 0; user_instances[point]++
    }
    user_instance[point SUBSEP instance] += count
    next
  }
  source = attr["f"]
  if (!(source in rtl_seen)) next
  arm = attr["t"] == "branch" || (attr["t"] == "line" && attr["o"] ~ /^(if|elsif|else|case)$$/)
  if (!arm) next
  if ((source ":" attr["l"]) in excluded) { excl_points[excluded[source ":" attr["l"]]]++; next }
  key = source ":" attr["l"] ":" attr["n"] ":" attr["o"]
  if (!(key in branch_seen)) { branch_seen[key] = 0; branches_total[source]++ }
  if (count + 0 > 0 && !branch_seen[key]) {
    branch_seen[key] = 1; branches_hit[source]++
  }
  next
}
END {
  printf "%-28s %17s %17s\n", "file", "lines", "branches"
  for (i = 1; i <= nrtl; i++) {
    source = rtl_file[i]
    all_lines += lines_total[source]; all_lines_hit += lines_hit[source]
    all_branches += branches_total[source]; all_branches_hit += branches_hit[source]
    if (!lines_total[source] && !branches_total[source]) {
      printf "%-28s %17s %17s\n", source, "no points", "no points"; continue
    }
    printf "%-28s %s %s\n", source, figure(lines_hit[source], lines_total[source]),
      figure(branches_hit[source], branches_total[source])
  }
  printf "%-28s %s %s\n", "total", figure(all_lines_hit, all_lines),
    figure(all_branches_hit, all_branches)
  for (i = 1; i <= nrtl; i++)
    if (missed_line[rtl_file[i]] != "")
      printf "missed lines %s:%s\n", rtl_file[i], missed_line[rtl_file[i]]
  for (key in branch_seen) {
    if (branch_seen[key]) continue
    split(key, part, ":"); printf "missed branch %s:%s %s\n", part[1], part[2], part[4]
  }
  for (i = 1; i <= nexcl; i++) {
    printf "excluded %s, %d line(s) from \"%s\" to \"%s\", %d point(s): %s\n", excl_file[i],
      excl_lines[i], excl_first[i], excl_last[i], excl_points[i], excl_reason[i]
    if (!excl_lines[i]) { printf "coverage: exclusion %d matches no line\n", i; bad = 1 }
  }
  nplan = split(plan, plan_point, " ")
  plan_hit = 0
  for (i = 1; i <= nplan; i++) {
    split(plan_point[i], part, ":"); name = part[1]; scope = part[2]; property = part[3]
    instances = user_instances[property] + 0; instances_hit = 0
    for (key in user_instance) {
      split(key, kp, SUBSEP)
      if (kp[1] == property && user_instance[key] > 0) instances_hit++
    }
    ok = instances > 0 && (scope == "each" ? instances_hit == instances : instances_hit > 0)
    printf "cover %-28s %-4s %-26s %8d hits, %d of %d instances%s\n", name, scope, property,
      user_hits[property], instances_hit, instances, ok ? "" : "  NOT HIT"
    if (!ok) {
      for (key in user_instance) {
        split(key, kp, SUBSEP)
        if (kp[1] == property && user_instance[key] == 0) printf "  never hit in %s\n", kp[2]
      }
    }
    plan_hit += ok
  }
  line_pct = percent(all_lines_hit, all_lines); branch_pct = percent(all_branches_hit, all_branches)
  printf "coverage: lines %.1f%%, branches %.1f%%, cover points %d/%d\n", line_pct, branch_pct,
    plan_hit, nplan
  if (!all_lines || !all_branches) { print "coverage: no RTL coverage points read"; bad = 1 }
  if (line_pct < target) { printf "coverage: lines below %d%%\n", target; bad = 1 }
  if (branch_pct < target) { printf "coverage: branches below %d%%\n", target; bad = 1 }
  if (plan_hit < nplan) { print "coverage: a cover point of the test plan was never hit"; bad = 1 }
  exit bad
}
endef
export COV_REPORT_AWK

.PHONY: coverage coverage-report
coverage:
	@$(call require,$(VERILATOR))
	@$(call require,$(VERILATOR_COVERAGE))
	@rm -rf $(COV_DAT_DIR) $(COV_BENCH_BUILD) && mkdir -p $(COV_DAT_DIR) $(COV_BENCH_BUILD)
	@echo "coverage: running the benches with $(COV_VFLAGS), logs in $(COV_BUILD)/*.log"
	@fail=0; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k -j$(COV_JOBS) BUILD=$(COV_BENCH_BUILD) \
	  COVERAGE_DAT_DIR=$(COV_DAT_DIR) BENCH_EXTRA_VFLAGS="$(COV_VFLAGS) $(COV_PLAN_SRC)" \
	  $(COV_RTL_BENCHES) > $(COV_BUILD)/rtl-benches.log 2>&1 & rtl_pid=$$!; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k -j$(COV_JOBS) BUILD=$(COV_BENCH_BUILD) \
	  COVERAGE_DAT_DIR=$(COV_DAT_DIR) BENCH_EXTRA_VFLAGS="$(COV_VFLAGS)" \
	  $(COV_UNIT_BENCHES) > $(COV_BUILD)/unit-benches.log 2>&1 & unit_pid=$$!; \
	wait $$rtl_pid || { echo "coverage: a bench of $(COV_RTL_BENCHES) failed:" \
	  "see $(COV_BUILD)/rtl-benches.log"; fail=1; }; \
	wait $$unit_pid || { echo "coverage: a bench of $(COV_UNIT_BENCHES) failed:" \
	  "see $(COV_BUILD)/unit-benches.log"; fail=1; }; \
	grep -h '^PASS' $(COV_BUILD)/rtl-benches.log $(COV_BUILD)/unit-benches.log || true; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-report || fail=1; \
	[ $$fail -eq 0 ]

# Merges the data files of the last coverage run and reports; fails on any missing file.
coverage-report:
	@$(call require,$(VERILATOR_COVERAGE))
	@missing=0; for group in $(COV_RUN_GROUPS); do \
	  case " $(COV_RUNS)" in *" $$group"*) ;; \
	    *) echo "coverage: no run of $$group expected, the bench lists are empty"; missing=1;; esac; \
	done; \
	for run in $(COV_RUNS); do \
	  [ -s $(COV_DAT_DIR)/$$run.dat ] || { echo "coverage: $(COV_DAT_DIR)/$$run.dat missing"; \
	    missing=1; }; \
	done; [ $$missing -eq 0 ]
	@[ -f $(COV_EXCLUSIONS) ] || { echo "coverage: $(COV_EXCLUSIONS) missing"; exit 1; }
	@$(VERILATOR_COVERAGE) --write $(COV_MERGED) $(patsubst %,$(COV_DAT_DIR)/%.dat,$(COV_RUNS)) \
	  > $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; exit 1; }
	@$(VERILATOR_COVERAGE) --write-info $(COV_INFO) $(COV_MERGED) >> $(COV_BUILD)/merge.log 2>&1 \
	  || { cat $(COV_BUILD)/merge.log; exit 1; }
	@rm -rf $(COV_BUILD)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(COV_BUILD)/annotated --annotate-points $(COV_MERGED) \
	  >> $(COV_BUILD)/merge.log 2>&1 || { cat $(COV_BUILD)/merge.log; exit 1; }
	@echo "coverage: $(words $(COV_RUNS)) runs merged; annotated sources in $(COV_BUILD)/annotated"
	@awk -v exclusions=$(COV_EXCLUSIONS) -v info=$(COV_INFO) -v target=$(COV_TARGET) \
	  -v plan="$(COV_PLAN_POINTS)" "$$COV_REPORT_AWK" $(COV_EXCLUSIONS) \
	  $(addprefix rtl/,$(shell cat $(RTL_F))) $(COV_INFO) $(COV_MERGED) > $(COV_REPORT) \
	  || status=$$?; cat $(COV_REPORT); exit $${status:-0}
