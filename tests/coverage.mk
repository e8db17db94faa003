# make coverage: for every block in BLOCKS, its benches rebuilt with Verilator line, user and
# toggle coverage and run, each run into its own data file; line and branch coverage of the block's
# file list per file and in total (from the runs merged by verilator_coverage), toggle coverage of
# every flop bit of the block, and the test plan's cover points. A block fails below 90 % of lines
# or branches (the specification's figure) or of flop bits, on a cover point never hit, a missing
# data file or a failing bench; `make coverage-block-<b>` runs one block.
#
# Each block's tests/<b>/coverage.mk sets (tests/README.md, Coverage):
#   <b>_COV_RTL_BENCHES   bench targets that compile the whole RTL: built with the cover modules
#                         and with toggle coverage
#   <b>_COV_UNIT_BENCHES  bench targets built without them
#   <b>_COV_PLAN_SRC      the cover modules of the test plan's points that no checker has
#   <b>_COV_RUNS          every run's name (data file <run>.dat); <b>_COV_RUN_GROUPS name prefixes
#                         that each must match a run, so an emptied bench list cannot pass
#   <b>_COV_TOGGLE_RUNS   the runs of the block top at its default parameters, whose toggles count
#   <b>_COV_PLAN_POINTS   name:scope:cover-property of every cover point of the test plan
#   <b>_COV_EXCLUSIONS    the exclusions file, every exclusion with its reason
#   <b>_COV_TOGGLE_KNOWN_ISSUE  only for a block whose flop-bit toggles are below target and listed
#                         in the README's known issues: the reason, printed; lines, branches and
#                         cover points still fail as usual, and meeting the target fails until
#                         the line is removed
COV_BUILD := $(BUILD)/coverage
VERILATOR_COVERAGE ?= verilator_coverage
# In percent: the specification's figure for lines and branches, and the one for flop bits.
COV_TARGET := 90
# Per instance, so every section of a cascade keeps its own counts of the same cover property.
COV_VFLAGS := --coverage-line --coverage-user --coverage-per-instance
# Toggle points on every signal up to this width, an unpacked array counted whole (the readout's
# descriptor FIFO, 16 entries of 80 bits, is 1280); a wider flop would have none and fails the
# check that every flop bit has its toggle points.
COV_TOGGLE_VFLAGS := --coverage-toggle --coverage-max-width 2048
# Make jobs of each of the two bench groups; every Verilator build also runs $(JOBS) jobs.
COV_JOBS := 4
# `make coverage` runs the blocks side by side, each with these bench jobs and build jobs: six
# blocks at 2 x 2 bench makes of 2 compile jobs keep the machine busy with about 48 compilers at
# the most (a coverage build's compiler takes 150 to 350 MB).
COV_BLOCK_JOBS := 2
COV_BLOCK_BUILD_JOBS := 2
# The makefile that included this one, so the bench runs see the same targets.
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

# Empty in ordinary runs; in the coverage runs each bench run writes its own data file.
bench_cov_file = $(if $(COVERAGE_DAT_DIR),+verilator+coverage+file+$(COVERAGE_DAT_DIR)/$(1).dat)
# Run names of a bench whose configurations are written name:generics.
cov_config_runs = $(foreach config,$(2),$(1)_$(firstword $(subst :, ,$(config))))

# A block without its coverage makefile fails its coverage target, not every other target.
include $(wildcard $(foreach block,$(BLOCKS),tests/$(block)/coverage.mk))

cov_dir = $(COV_BUILD)/$(1)
# The lists that block $(1) has not set: its coverage fails without them (one bench list is enough).
COV_BLOCK_VARS := COV_RUNS COV_TOGGLE_RUNS COV_PLAN_POINTS COV_EXCLUSIONS
cov_unset = $(strip $(foreach var,$(COV_BLOCK_VARS),$(if $(strip $($(1)_$(var))),,$(1)_$(var))) \
  $(if $(strip $($(1)_COV_RTL_BENCHES) $($(1)_COV_UNIT_BENCHES)),,$(1)_COV_RTL_BENCHES))
# Verilator flags of block $(1)'s two bench groups.
cov_rtl_vflags = $(COV_VFLAGS) $(COV_TOGGLE_VFLAGS) $($(1)_COV_PLAN_SRC)
cov_unit_vflags = $(COV_VFLAGS)
# The hard macros of block $(1): its simulation models, one module per file named as the module.
# The flop list reads them as black boxes: a macro's own registers are not the block's flops.
cov_macros = $(basename $(notdir $($(1)_MODELS)))
# The data files of block $(1)'s toggle runs.
cov_toggle_dats = $(patsubst %,$(call cov_dir,$(1))/dat/%.dat,$($(1)_COV_TOGGLE_RUNS))

# Reads, in this order: the exclusions, the block's RTL sources, the merged lcov file, the merged
# data file without toggle points, the Yosys dump of the block's flops, then the toggle runs' data
# files twice (first to find the block top's instance in each, then to count its flops' toggles).
# Lines: the lcov DA records of rtl/*.sv (a source line with any coverage point). Branches: every
# arm point, of Verilator's branch type (if/else, ?:) or a line point on an if, else-if, else or
# case arm, counted once per source position over all instances and runs.
# Flop bits: the Q outputs of every flop cell of the elaborated, flattened block at its default
# parameters, named by instance path and the signal the always_ff assigns; a Verilator toggle
# point of the block top's instance belongs to a flop when its instance path and signal name, less
# its bit index and any struct member or array index, is that name, and every flop must have
# exactly one point pair per bit. Verilator counts toggles from a zero shadow copy, so the random
# start state and the first reset can add one rise and one fall that the design never made: a bit
# counts as toggled when one run shows it rising at least twice and falling at least twice.
define COV_REPORT_AWK
function percent(hit, total) { return total ? 100.0 * hit / total : 0 }
function figure(hit, total) {
  if (!total) return sprintf("%17s", "none")
  return sprintf("%5d/%-5d %5.1f%%", hit, total, percent(hit, total))
}
function glob_regex(pattern,    out, i, char) {
  out = "^"
  for (i = 1; i <= length(pattern); i++) {
    char = substr(pattern, i, 1)
    if (char == "*") out = out ".*"
    else if (index("\\^$$.[]|()+?{}", char)) out = out "\\" char
    else out = out char
  }
  return out "$$"
}
function parse_point(line,    body, nattr, i, cut) {
  body = line; sub(/^C '/, "", body); sub(/' [0-9]+$$/, "", body)
  nattr = split(body, pair, "\001")
  delete attr
  for (i = 1; i <= nattr; i++) {
    cut = index(pair[i], "\002")
    if (cut) attr[substr(pair[i], 1, cut - 1)] = substr(pair[i], cut + 1)
  }
  point_count = line; sub(/^.*' /, "", point_count)
}
function flop_of(name,    base) {
  if (name in flop_cache) return flop_cache[name]
  base = name; sub(/\[[0-9]+\]$$/, "", base)
  # An array element's index or a struct member: Yosys names the whole array or struct one flop.
  while (!(base in flop_bits)) {
    if (match(base, /\[[0-9]+\]$$/) || match(base, /\.[^.]*$$/)) base = substr(base, 1, RSTART - 1)
    else break
  }
  flop_cache[name] = (base in flop_bits) ? base : ""
  return flop_cache[name]
}
# "7 0 1 2 5" as "0-2 5 7".
function index_ranges(text,    count, value, i, j, swap, out, first) {
  count = split(text, value, " ")
  for (i = 2; i <= count; i++)
    for (j = i; j > 1 && value[j - 1] + 0 > value[j] + 0; j--) {
      swap = value[j]; value[j] = value[j - 1]; value[j - 1] = swap
    }
  out = ""
  for (i = 1; i <= count; i = j + 1) {
    for (j = i; j < count && value[j + 1] == value[j] + 1; j++) continue
    first = (j > i) ? value[i] "-" value[j] : value[i]
    out = out (out == "" ? "" : " ") first
  }
  return out
}
function finish_run(    name) {
  for (name in run_rise)
    if (run_rise[name] >= 2 && run_fall[name] >= 2) toggled[name] = 1
  delete run_rise; delete run_fall; run_open = 0
}
BEGIN {
  nexcl = 0; ntexcl = 0; bad = 0; nflop = 0; run_open = 0
  ntoggle = split(toggle_runs, toggle_list, " ")
  for (i = 1; i <= ntoggle; i++) toggle_file[toggle_list[i]] = 1
  top_page = "\001page\002v_toggle/" top
}
FILENAME == exclusions {
  if ($$0 ~ /^[ \t]*(#|$$)/) next
  nfield = split($$0, field, / \| /)
  if (field[1] == "toggle") {
    if (nfield != 3 || field[3] ~ /^[ \t]*$$/) {
      printf "coverage: %s line %d is not toggle | flop bits | reason: %s\n", exclusions, FNR, $$0
      bad = 1; next
    }
    ntexcl++; texcl_pattern[ntexcl] = field[2]; texcl_regex[ntexcl] = glob_regex(field[2])
    texcl_reason[ntexcl] = field[3]
    next
  }
  if (nfield != 4 || field[4] ~ /^[ \t]*$$/) {
    printf "coverage: %s line %d is not file | first | last | reason: %s\n", exclusions, FNR, $$0
    bad = 1; next
  }
  nexcl++; excl_file[nexcl] = field[1]; excl_first[nexcl] = field[2]; excl_last[nexcl] = field[3]
  excl_reason[nexcl] = field[4]
  next
}
FILENAME == flops {
  if ($$1 == "attribute" && $$2 == "\\src") { cell_src = $$3; gsub(/"/, "", cell_src); next }
  if ($$1 == "cell") { cell_type = $$2; cell_name = $$3; cell_width = 0; cell_q = ""; next }
  if (cell_type == "") next
  if ($$1 == "parameter" && $$2 == "\\WIDTH") cell_width = $$3 + 0
  if ($$1 == "connect" && $$2 == "\\Q") cell_q = $$0
  if ($$1 != "end") next
  split(cell_q, q_field, " ")
  one_signal = q_field[3] ~ /^\\/ && q_field[5] == "" && cell_width
  if (q_field[4] != "" && q_field[4] !~ /^\[[0-9:]+\]$$/) one_signal = 0
  if (cell_type ~ /^\$$mem/) {
    printf "coverage: memory cell %s (%s) has no flop bits to count\n", cell_name, cell_type
    bad = 1
  } else if (!one_signal) {
    printf "coverage: flop %s: output not one named signal: %s\n", cell_name, cell_q; bad = 1
  } else {
    wire = substr(q_field[3], 2); source = cell_src; sub(/:.*$$/, "", source)
    if (!(wire in flop_bits)) { nflop++; flop_name[nflop] = wire; flop_file[wire] = source }
    flop_bits[wire] += cell_width
  }
  cell_type = ""; delete q_field
  next
}
FNR == 1 && (FILENAME in toggle_file) {
  if (run_open) finish_run()
  passes[FILENAME]++
  if (passes[FILENAME] == 2) {
    if (!(FILENAME in run_scope)) {
      printf "coverage: %s has no toggle points of %s\n", FILENAME, top; bad = 1
    } else if (FILENAME in run_scopes) {
      printf "coverage: %s has more than one instance of %s\n", FILENAME, top; bad = 1
    } else { run_open = 1; scope = run_scope[FILENAME] }
  }
}
FILENAME in toggle_file {
  if (passes[FILENAME] == 1) {
    if (!index($$0, top_page "\001") && !index($$0, top_page "__")) next
    parse_point($$0)
    if (attr["t"] != "toggle") next
    if (!(FILENAME in run_scope)) run_scope[FILENAME] = attr["h"]
    else if (run_scope[FILENAME] != attr["h"]) run_scopes[FILENAME] = 1
    next
  }
  if (!run_open || !index($$0, "\001t\002toggle\001")) next
  parse_point($$0)
  instance = attr["h"]
  if (instance == scope) relative = ""
  else if (index(instance, scope ".") == 1) relative = substr(instance, length(scope) + 2) "."
  else next
  if (!match(attr["o"], /:[01]->[01]$$/)) next
  name = relative substr(attr["o"], 1, RSTART - 1)
  wire = flop_of(name)
  if (wire == "") next
  if (!(name in bit_flop)) { bit_flop[name] = wire; flop_points[wire]++ }
  if (substr(attr["o"], RSTART + 1) == "0->1") run_rise[name] += point_count
  else run_fall[name] += point_count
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
  parse_point($$0); count = point_count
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
  if (run_open) finish_run()
  for (i = 1; i <= nflop; i++) {
    wire = flop_name[i]
    if (flop_points[wire] != flop_bits[wire]) {
      printf "coverage: flop %s has %d bits but %d toggle points\n", wire, flop_bits[wire],
        flop_points[wire] + 0
      bad = 1
    }
  }
  for (name in bit_flop) {
    wire = bit_flop[name]; source = flop_file[wire]
    for (i = 1; i <= ntexcl; i++) if (name ~ texcl_regex[i]) break
    if (i <= ntexcl) { texcl_bits[i]++; continue }
    toggles_total[source]++
    if (name in toggled) toggles_hit[source]++
    else {
      base = name
      if (match(name, /\[[0-9]+\]$$/)) {
        base = substr(name, 1, RSTART - 1)
        missed_bits[base] = missed_bits[base] " " substr(name, RSTART + 1, RLENGTH - 2)
      } else missed_bits[base] = missed_bits[base] ""
    }
  }
  printf "%-28s %17s %17s %17s\n", "file", "lines", "branches", "flop bit toggles"
  for (i = 1; i <= nrtl; i++) {
    source = rtl_file[i]
    all_lines += lines_total[source]; all_lines_hit += lines_hit[source]
    all_branches += branches_total[source]; all_branches_hit += branches_hit[source]
    all_toggles += toggles_total[source]; all_toggles_hit += toggles_hit[source]
    if (!lines_total[source] && !branches_total[source] && !toggles_total[source]) {
      printf "%-28s %17s %17s %17s\n", source, "no points", "no points", "no flops"; continue
    }
    printf "%-28s %s %s %s\n", source, figure(lines_hit[source], lines_total[source]),
      figure(branches_hit[source], branches_total[source]),
      figure(toggles_hit[source], toggles_total[source])
  }
  printf "%-28s %s %s %s\n", "total", figure(all_lines_hit, all_lines),
    figure(all_branches_hit, all_branches), figure(all_toggles_hit, all_toggles)
  for (i = 1; i <= nrtl; i++)
    if (missed_line[rtl_file[i]] != "")
      printf "missed lines %s:%s\n", rtl_file[i], missed_line[rtl_file[i]]
  for (key in branch_seen) {
    if (branch_seen[key]) continue
    split(key, part, ":"); printf "missed branch %s:%s %s\n", part[1], part[2], part[4]
  }
  for (base in missed_bits) {
    if (missed_bits[base] == "") printf "missed toggle %s\n", base
    else printf "missed toggle %s, bits %s\n", base, index_ranges(missed_bits[base])
  }
  for (i = 1; i <= nexcl; i++) {
    printf "excluded %s, %d line(s) from \"%s\" to \"%s\", %d point(s): %s\n", excl_file[i],
      excl_lines[i], excl_first[i], excl_last[i], excl_points[i], excl_reason[i]
    if (!excl_lines[i]) { printf "coverage: exclusion %d matches no line\n", i; bad = 1 }
  }
  for (i = 1; i <= ntexcl; i++) {
    printf "excluded toggle %s, %d flop bit(s): %s\n", texcl_pattern[i], texcl_bits[i],
      texcl_reason[i]
    if (!texcl_bits[i]) {
      printf "coverage: toggle exclusion %s matches no flop bit\n", texcl_pattern[i]; bad = 1
    }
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
  toggle_pct = percent(all_toggles_hit, all_toggles)
  printf "coverage %s: lines %.1f%%, branches %.1f%%, flop bit toggles %.1f%% over %d run(s), " \
    "cover points %d/%d\n", block, line_pct, branch_pct, toggle_pct, ntoggle, plan_hit, nplan
  if (!all_lines || !all_branches) { print "coverage: no RTL coverage points read"; bad = 1 }
  if (!nflop || !all_toggles) { print "coverage: no flop bits or no toggle points read"; bad = 1 }
  if (line_pct < target) { printf "coverage: lines below %d%%\n", target; bad = 1 }
  if (branch_pct < target) { printf "coverage: branches below %d%%\n", target; bad = 1 }
  if (toggle_pct < target && toggle_known != "") {
    printf "coverage: flop bit toggles below %d%%, a known issue of the block (README.md): %s\n",
      target, toggle_known
  } else if (toggle_pct < target) { printf "coverage: flop bit toggles below %d%%\n", target; bad = 1 }
  if (toggle_pct >= target && toggle_known != "") {
    print "coverage: toggles meet the target but the block lists them as a known issue"; bad = 1
  }
  if (plan_hit < nplan) { print "coverage: a cover point of the test plan was never hit"; bad = 1 }
  exit bad
}
endef
export COV_REPORT_AWK

.PHONY: coverage coverage-report $(addprefix coverage-block-,$(BLOCKS)) \
  $(addprefix coverage-report-block-,$(BLOCKS))

# The blocks side by side; each block's output is kept in a log and printed whole, in block order.
COV_LOGS := $(COV_BUILD)/logs
coverage:
	@rm -rf $(COV_LOGS) && mkdir -p $(COV_LOGS)
	@for block in $(BLOCKS); do \
	  { $(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-block-$$block \
	      COV_JOBS=$(COV_BLOCK_JOBS) JOBS=$(COV_BLOCK_BUILD_JOBS) > $(COV_LOGS)/$$block.log 2>&1; \
	    echo $$? > $(COV_LOGS)/$$block.rc; } & \
	done; wait
	@failed=""; for block in $(BLOCKS); do \
	  cat $(COV_LOGS)/$$block.log; \
	  [ -f $(COV_LOGS)/$$block.rc ] && [ "$$(cat $(COV_LOGS)/$$block.rc)" -eq 0 ] \
	    || failed="$$failed $$block"; \
	done; [ -z "$$failed" ] || { echo "coverage: failed for$$failed"; exit 1; }; \
	echo "coverage: $(words $(BLOCKS)) blocks at target"

coverage-report:
	@failed=""; for block in $(BLOCKS); do \
	  $(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-report-block-$$block \
	    || failed="$$failed $$block"; \
	done; [ -z "$$failed" ] || { echo "coverage-report: failed for$$failed"; exit 1; }

# Starts bench group $(2) (rtl or unit) of block $(1), whose benches are $(3), in the background
# with its pid in $$<group>_pid; nothing when $(3) is empty.
define cov_bench_group
$(if $(strip $(3)),$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k -j$(COV_JOBS) \
  BUILD=$(call cov_dir,$(1))/benches COVERAGE_DAT_DIR=$(call cov_dir,$(1))/dat \
  BENCH_EXTRA_VFLAGS="$(call cov_$(2)_vflags,$(1))" $(3) \
  > $(call cov_dir,$(1))/$(2)-benches.log 2>&1 & $(2)_pid=$$!;)
endef
# Waits for that group and sets fail when one of its benches failed.
define cov_bench_wait
$(if $(strip $(3)),wait $$$(2)_pid || { echo "coverage $(1): a bench of $(strip $(3)) failed:" \
  "see $(call cov_dir,$(1))/$(2)-benches.log"; fail=1; };)
endef

$(addprefix coverage-block-,$(BLOCKS)): coverage-block-%:
	@$(call require,$(VERILATOR))
	@$(call require,$(VERILATOR_COVERAGE))
	@[ -z "$(call cov_unset,$*)" ] \
	  || { echo "coverage $*: not set (tests/$*/coverage.mk): $(call cov_unset,$*)"; exit 1; }
	@rm -rf $(call cov_dir,$*) && mkdir -p $(call cov_dir,$*)/dat $(call cov_dir,$*)/benches
	@echo "coverage $*: running the benches with $(COV_VFLAGS), those of the whole RTL also with" \
	  "$(COV_TOGGLE_VFLAGS); logs in $(call cov_dir,$*)/*.log"
	@fail=0; \
	$(call cov_bench_group,$*,rtl,$($*_COV_RTL_BENCHES)) \
	$(call cov_bench_group,$*,unit,$($*_COV_UNIT_BENCHES)) \
	$(call cov_bench_wait,$*,rtl,$($*_COV_RTL_BENCHES)) \
	$(call cov_bench_wait,$*,unit,$($*_COV_UNIT_BENCHES)) \
	grep -h '^PASS' $(call cov_dir,$*)/*-benches.log || true; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) coverage-report-block-$* || fail=1; \
	[ $$fail -eq 0 ]

# Merges the data files of the block's last coverage run and reports; fails on any missing file.
# The toggle points are kept out of the merge: verilator_coverage would give each signal's
# declaration a line record.
$(addprefix coverage-report-block-,$(BLOCKS)): coverage-report-block-%:
	@$(call require,$(VERILATOR_COVERAGE))
	@$(call require,$(YOSYS))
	@missing=0; for group in $($*_COV_RUN_GROUPS); do \
	  case " $($*_COV_RUNS)" in *" $$group"*) ;; \
	    *) echo "coverage $*: no run of $$group expected, a bench list is empty"; missing=1;; esac; \
	done; \
	for run in $($*_COV_TOGGLE_RUNS); do \
	  case " $($*_COV_RUNS) " in *" $$run "*) ;; \
	    *) echo "coverage $*: toggle run $$run is not one of the runs"; missing=1;; esac; \
	done; \
	for run in $($*_COV_RUNS); do \
	  [ -s $(call cov_dir,$*)/dat/$$run.dat ] \
	    || { echo "coverage $*: $(call cov_dir,$*)/dat/$$run.dat missing"; missing=1; }; \
	done; [ $$missing -eq 0 ]
	@[ -f "$($*_COV_EXCLUSIONS)" ] || { echo "coverage $*: $($*_COV_EXCLUSIONS) missing"; exit 1; }
	@rm -rf $(call cov_dir,$*)/code && mkdir -p $(call cov_dir,$*)/code
	@toggle=$$(printf '\001t\002toggle\001'); for run in $($*_COV_RUNS); do \
	  grep -a -v -F "$$toggle" $(call cov_dir,$*)/dat/$$run.dat > $(call cov_dir,$*)/code/$$run.dat; \
	done
	@$(VERILATOR_COVERAGE) --write $(call cov_dir,$*)/merged.dat \
	  $(patsubst %,$(call cov_dir,$*)/code/%.dat,$($*_COV_RUNS)) > $(call cov_dir,$*)/merge.log 2>&1 \
	  || { cat $(call cov_dir,$*)/merge.log; exit 1; }
	@$(VERILATOR_COVERAGE) --write-info $(call cov_dir,$*)/merged.info $(call cov_dir,$*)/merged.dat \
	  >> $(call cov_dir,$*)/merge.log 2>&1 || { cat $(call cov_dir,$*)/merge.log; exit 1; }
	@rm -rf $(call cov_dir,$*)/annotated
	@$(VERILATOR_COVERAGE) --annotate $(call cov_dir,$*)/annotated --annotate-points \
	  $(call cov_dir,$*)/merged.dat >> $(call cov_dir,$*)/merge.log 2>&1 \
	  || { cat $(call cov_dir,$*)/merge.log; exit 1; }
	@echo "coverage $*: $(words $($*_COV_RUNS)) runs merged; annotated sources in" \
	  "$(call cov_dir,$*)/annotated"
	@$(YOSYS) -q -l $(call cov_dir,$*)/flops.log -p "read_slang --top $(call block_top,$*) \
	  $(addprefix --blackboxed-module ,$(call cov_macros,$*)) \
	  $(addprefix rtl/,$(shell cat $(call block_f,$*))) $($*_MODELS); \
	  hierarchy -check -top $(call block_top,$*); \
	  proc; flatten; tee -q -o $(call cov_dir,$*)/flops.il dump t:\$$*dff* t:\$$mem*"
	@awk -v exclusions=$($*_COV_EXCLUSIONS) -v info=$(call cov_dir,$*)/merged.info \
	  -v flops=$(call cov_dir,$*)/flops.il -v target=$(COV_TARGET) -v block=$* \
	  -v toggle_known="$($*_COV_TOGGLE_KNOWN_ISSUE)" \
	  -v top=$(call block_top,$*) -v plan="$($*_COV_PLAN_POINTS)" \
	  -v toggle_runs="$(call cov_toggle_dats,$*)" \
	  "$$COV_REPORT_AWK" $($*_COV_EXCLUSIONS) $(addprefix rtl/,$(shell cat $(call block_f,$*))) \
	  $(call cov_dir,$*)/merged.info $(call cov_dir,$*)/merged.dat $(call cov_dir,$*)/flops.il \
	  $(call cov_toggle_dats,$*) $(call cov_toggle_dats,$*) \
	  > $(call cov_dir,$*)/report.txt || status=$$?; cat $(call cov_dir,$*)/report.txt; \
	  exit $${status:-0}
