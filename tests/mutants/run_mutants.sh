#!/usr/bin/env bash
# Runs one block's mutant table tests/<block>/mutants/mutants.tsv: plants each row's one-line fault
# in a copy of rtl/ and runs the row's make target on the copy (or its eqy proofs). With --top
# TARGET it runs every row against that top-level bench instead and checks the table's top column:
# killed means the bench's comparison of the pins fails, not only a bound checker's assertion.
# Fails on a survivor, an invalid or stale row, a malformed table or a failing unmutated baseline.
set -euo pipefail
cd "$(dirname "$0")/../.."
usage() {
  echo "usage: $0 [--top TARGET] BLOCK (run by make mutants or make mutants-top)" >&2
  exit 2
}

# Set by tests/mutants/mutants.mk: the block's bench targets, and the make variables naming the RTL
# folder a bench compiles (each mutant run points every one of them at its copy).
TESTS="${MUTANT_TESTS:-}"
RTL_VARS="${MUTANT_RTL_VARS:-}"
BUILD="${BUILD:-build}"
PARALLEL="${MUTANT_PARALLEL:-4}"
MAKE_JOBS="${MUTANT_MAKE_JOBS:-2}"
# Wall-clock limit of one make run; reaching it makes the row invalid, never killed.
RUN_TIMEOUT="${MUTANT_TIMEOUT:-900}"
MAX_WAIVED=2
ROWS_WANTED=30

# Internal entry points, one per parallel job: --one BLOCK ID and --baseline BLOCK TARGET.
MODE=all
case "${1:-}" in
  --one | --baseline) MODE=${1#--}; BLOCK=${2:?}; ARG=${3:?} ;;
  --top) export MUTANT_TOP_TARGET=${2:-}; BLOCK=${3:-}; [ -n "$MUTANT_TOP_TARGET" ] || usage ;;
  *) BLOCK=${1:-} ;;
esac
[ -n "$BLOCK" ] || usage
TOP_TARGET="${MUTANT_TOP_TARGET:-}"
DIR="tests/$BLOCK/mutants"
TABLE="$DIR/mutants.tsv"
OUT="$BUILD/mutants/$BLOCK${TOP_TARGET:+-top}"

rows() { grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$TABLE"; }

# Against the top bench an assertion reports but does not stop the simulation, so every case runs
# to its end and its log shows whether the pins differ from the model as well.
make_vars() {
  local dir=$1 rtl=$2 var
  printf '%s ' "BUILD=$dir" "JOBS=$MAKE_JOBS"
  for var in $RTL_VARS; do printf '%s ' "$var=$rtl"; done
  [ -z "$TOP_TARGET" ] || printf '%s ' "BENCH_EXTRA_RUNFLAGS=+verilator+error+limit+1000000"
}

# What a top bench prints when the pins differ from the model or miss a target: the scoreboard's
# MISMATCH, the meter's TARGET ERROR, a case's latency, throughput or output count, the accuracy.
PIN_RE='MISMATCH|TARGET ERROR|^FAIL accuracy|FAIL above|^FAIL [^ ]+: '
PIN_RE+='(latency|throughput|no output|no latency)'

# Run-time failure of a bench: its $fatal (mismatch or cycle watchdog), an assertion, or a failed
# measurement. Build errors and time-outs are looked for first and are never a kill.
BUILD_ERROR_RE='Exiting due to|build failed|: error: |No rule to make target|Traceback'
classify_failure() {
  local log=$1
  if grep -q -E "$BUILD_ERROR_RE" "$log"; then
    echo "invalid build-error"
  elif grep -q -E '%Fatal|Assertion failed|watchdog|mismatch|MISMATCH|^FAIL ' "$log"; then
    echo "killed"
  else
    echo "invalid no-run-time-failure-found"
  fi
}

first_failure_line() {
  grep -m1 -E '%Fatal|%Error|watchdog|MISMATCH|^FAIL|Exiting due to|error:' "$1" \
    | cut -c1-160 || true
}

# Runs make target $1 on the RTL folder $3, log in $2/run.log; prints "status detail". Against the
# top bench the status is pins (the pins differ), checker (only an assertion or a cover count
# failed) or survived, read from every log of the run (each case writes its own).
run_target() {
  local target=$1 dir=$2 rtl=$3 rc=0 logs
  # shellcheck disable=SC2046
  timeout "$RUN_TIMEOUT" make --no-print-directory "$target" $(make_vars "$dir" "$rtl") \
    >"$dir/run.log" 2>&1 || rc=$?
  if [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "invalid time-out after ${RUN_TIMEOUT} s"
  elif [ -n "$TOP_TARGET" ] && ! grep -q -E "$BUILD_ERROR_RE" "$dir/run.log"; then
    mapfile -t logs < <(find "$dir" -name '*.log' ! -name build.log ! -name apply.log)
    if grep -q -h -E "$PIN_RE" "${logs[@]}"; then
      echo "pins $(grep -h -m1 -E "$PIN_RE" "${logs[@]}" | head -n1 | cut -c1-160)"
    elif grep -q -h 'Assertion failed' "${logs[@]}"; then
      echo "checker $(grep -h -o 'Assertion failed in [^:]*' "${logs[@]}" | sed 's/.*\.//' \
        | sort | uniq -c | sort -rn | awk '{ printf "%s%s x%s", sep, $2, $1; sep = ", " }')"
    elif [ $rc -ne 0 ] && grep -q -E '^FAIL .*cover' "$dir/run.log"; then
      echo "checker $(grep -m1 -E '^FAIL .*cover' "$dir/run.log" | cut -c1-160)"
    elif [ $rc -eq 0 ]; then
      echo "survived $target passed on the mutant, no assertion fired"
    else
      echo "invalid no pin, assertion or cover failure found: $(first_failure_line "$dir/run.log")"
    fi
  elif [ $rc -eq 0 ]; then
    echo "survived $target passed on the mutant"
  else
    local status detail
    read -r status detail <<<"$(classify_failure "$dir/run.log")"
    echo "$status ${detail:+$detail: }$(first_failure_line "$dir/run.log")"
  fi
}

# Proves the row's tests/<block>/mutants/<id>_*.eqy from the mutant folder (gold/ and rtl/ there).
run_proofs() {
  local id=$1 dir=$2 status=equivalent detail="" proof name
  local proofs=("$DIR/$id"_*.eqy)
  [ -e "${proofs[0]}" ] || { echo "invalid no $DIR/${id}_*.eqy"; return; }
  for proof in "${proofs[@]}"; do
    name=$(basename "$proof" .eqy)
    if (cd "$dir" && timeout "$RUN_TIMEOUT" eqy -f -d "eqy_$name" "$OLDPWD/$proof") \
      >>"$dir/run.log" 2>&1 && grep -q 'DONE (PASS, rc=0)' "$dir/eqy_$name/logfile.txt"; then
      detail="$detail $name proved"
    elif grep -q 'DONE (FAIL' "$dir/eqy_$name/logfile.txt" 2>/dev/null; then
      status=survived; detail="$detail $name not equivalent"
    else
      status=invalid; detail="$detail $name did not finish"
    fi
  done
  echo "$status$detail"
}

run_one() {
  local id=$1 row file line class old new target top note dir rtl start status detail
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  IFS=$'\t' read -r _ file line class old new target top note <<<"$row"
  dir="$OUT/$id"; rtl="$dir/rtl"
  rm -rf "$dir"; mkdir -p "$dir"; cp -r rtl "$rtl"
  start=$SECONDS
  if ! python3 - "$rtl/${file#rtl/}" "$line" "$old" "$new" >"$dir/apply.log" 2>&1 <<'PY'
import sys
path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
lines = open(path).read().split("\n")
found = lines[line - 1].count(old)
if found != 1:
    sys.exit(f"old text found {found} times on line {line}: {lines[line - 1].strip()}")
lines[line - 1] = lines[line - 1].replace(old, new)
open(path, "w").write("\n".join(lines))
PY
  then
    status=mismatch; detail=$(cat "$dir/apply.log")
  elif [ -n "$TOP_TARGET" ]; then
    # Against the top bench the table's top column is the claim: killed, or no pin can show it.
    target=$TOP_TARGET
    read -r status detail <<<"$(run_target "$target" "$dir" "$rtl")"
    case "$status:$top" in
      pins:killed) status=killed ;;
      pins:*) status=disagrees; detail="the pins differ, but the top column says '$top': $detail" ;;
      checker:killed | survived:killed)
        detail="the top column says killed, but the pins agree with the model ($status: $detail)"
        status=survived ;;
      checker:*) status=missed; detail="no pin differs, as the table says; caught by $detail" ;;
      survived:*) status=missed; detail="no pin differs, no assertion fires, as the table says" ;;
    esac
  elif [ "$target" = waived ]; then
    status=waived; detail=$note
  elif [ "$target" = equivalent ]; then
    cp -r rtl "$dir/gold"
    read -r status detail <<<"$(run_proofs "$id" "$dir")"
    rm -rf "$dir/gold"
  else
    read -r status detail <<<"$(run_target "$target" "$dir" "$rtl")"
  fi
  printf '%s\t%s\t%s\t%s:%s\t%s\t%ss\t%s\n' "$status" "$id" "$class" "$file" "$line" "$target" \
    "$((SECONDS - start))" "$detail" >"$dir/result"
  # The verdict and the logs stay; the mutant's compiled objects go, or thirty builds fill the disk.
  find "$dir" -type f \( -name '*.o' -o -name '*.a' -o -name '*.cpp' -o -name '*.h' -o -name '*.d' \
    -o -name '*.gch' \) -delete
  echo "mutant $BLOCK/$id: $status ($((SECONDS - start)) s)"
}

run_baseline() {
  local target=$1 dir="$OUT/baseline/$1" status detail
  rm -rf "$dir"; mkdir -p "$dir"
  read -r status detail <<<"$(run_target "$target" "$dir" rtl)"
  if [ "$status" = survived ]; then echo "baseline $target: passes on rtl/"
  else
    echo "baseline $target: FAILS on rtl/ ($status), see $dir/run.log"
    echo fail >"$dir/failed"
  fi
}

case $MODE in
  one) run_one "$ARG"; exit 0 ;;
  baseline) run_baseline "$ARG"; exit 0 ;;
esac

for tool in make python3 verilator eqy yosys timeout; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done
[ -n "$TESTS" ] && [ -n "$RTL_VARS" ] \
  || { echo "error: MUTANT_TESTS or MUTANT_RTL_VARS unset: run through make" >&2; exit 1; }
[ -f "$TABLE" ] || { echo "error: $TABLE missing (a block without a table yet must be" \
  "listed in MUTANTS_PENDING)" >&2; exit 1; }

# The table itself: 30 rows of 9 fields, 15 control and 15 datapath, unique ids, known targets,
# a top column that says killed or why no pin can show the fault, and a note.
bad=0
[ "$(rows | wc -l)" -eq $ROWS_WANTED ] \
  || { echo "table: $(rows | wc -l) rows, expected $ROWS_WANTED"; bad=1; }
for class in control datapath; do
  count=$(rows | awk -F'\t' -v class=$class '$4 == class' | wc -l)
  [ "$count" -eq $((ROWS_WANTED / 2)) ] || { echo "table: $count $class rows"; bad=1; }
done
[ -z "$(rows | cut -f1 | sort | uniq -d)" ] || { echo "table: duplicate ids"; bad=1; }
rows | awk -F'\t' 'NF != 9 { print "table: " $1 " has " NF " fields, expected 9"; bad = 1 }
  END { exit bad }' || bad=1
while IFS=$'\t' read -r id file line class old new target top note; do
  [ -n "$note" ] || { echo "table: $id has no note"; bad=1; }
  [ -f "$file" ] || { echo "table: $id: $file missing"; bad=1; }
  case " $TESTS equivalent waived " in
    *" $target "*) ;;
    *) echo "table: $id: unknown test '$target'"; bad=1 ;;
  esac
  case $top in
    killed | "no pin: "?*) ;;
    *) echo "table: $id: top column '$top' is neither 'killed' nor 'no pin: <reason>'"; bad=1 ;;
  esac
done < <(rows)
[ $bad -eq 0 ] || { echo "mutants $BLOCK: table malformed" >&2; exit 1; }

mkdir -p "$OUT"
run_start=$SECONDS
# A bench failing on the unmutated RTL would kill every mutant for nothing: run each target first.
if [ -n "$TOP_TARGET" ]; then targets=$TOP_TARGET
else targets=$(rows | cut -f7 | grep -v -x -e equivalent -e waived | sort -u)
fi
echo "mutants $BLOCK: unmutated baseline of $(echo $targets)"
printf '%s\n' $targets | xargs -P "$PARALLEL" -I{} "$0" --baseline "$BLOCK" {}
baseline_bad=""
for target in $targets; do
  [ ! -f "$OUT/baseline/$target/failed" ] || baseline_bad="$baseline_bad $target"
done

echo "mutants $BLOCK: $(rows | wc -l) mutants${TOP_TARGET:+ against $TOP_TARGET}," \
  "$PARALLEL at once, $MAKE_JOBS Verilator jobs each"
rows | cut -f1 | xargs -P "$PARALLEL" -I{} "$0" --one "$BLOCK" {}

# One line per mutant, in table order; a kill by a target that fails unmutated is no kill.
passed=0; failed=0; waived=0; killed=0; missed=0
while IFS=$'\t' read -r id _ _ _ _ _ target _; do
  result=$(cat "$OUT/$id/result" 2>/dev/null || printf 'invalid\t%s\tno result\n' "$id")
  status=${result%%$'\t'*}
  [ -z "$TOP_TARGET" ] || target=$TOP_TARGET
  if [ "$status" = killed ] && [[ " $baseline_bad " == *" $target "* ]]; then
    result="invalid${result#killed} (baseline of $target fails)"; status=invalid
  fi
  echo "$result"
  case $status in
    killed) killed=$((killed + 1)); passed=$((passed + 1)) ;;
    equivalent) passed=$((passed + 1)) ;;
    missed) missed=$((missed + 1)); passed=$((passed + 1)) ;;
    waived) waived=$((waived + 1)); passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < <(rows)
[ -z "$baseline_bad" ] || echo "mutants $BLOCK: baseline fails for:$baseline_bad"
if [ $waived -gt $MAX_WAIVED ]; then
  echo "mutants $BLOCK: $waived waived, at most $MAX_WAIVED allowed"
  failed=$((failed + waived - MAX_WAIVED))
fi
elapsed="$(((SECONDS - run_start) / 60)) min $(((SECONDS - run_start) % 60)) s"
if [ -n "$TOP_TARGET" ]; then
  echo "mutants-top $BLOCK: $killed killed by $TOP_TARGET, $missed missed where the table says" \
    "no pin shows the fault, $failed failed; $elapsed"
else
  echo "mutants $BLOCK: $passed passed, $failed failed ($killed killed, $waived waived," \
    "the rest proved equivalent); $elapsed"
fi
[ $failed -eq 0 ] && [ -z "$baseline_bad" ]
