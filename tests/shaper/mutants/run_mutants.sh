#!/usr/bin/env bash
# Runs every row of tests/shaper/mutants/mutants.tsv: plants the row's one-line fault in a copy of rtl/,
# runs the row's make target on the copy (or its eqy proofs) and says killed, equivalent, survived
# or invalid. Fails on a survivor, an invalid row, a stale old text or a failing unmutated baseline.
set -euo pipefail
cd "$(dirname "$0")/../.."
TABLE=tests/shaper/mutants/mutants.tsv
BUILD="${BUILD:-build}"
OUT="$BUILD/mutants"
PARALLEL="${MUTANT_PARALLEL:-4}"
MAKE_JOBS="${MUTANT_MAKE_JOBS:-2}"
# Wall-clock limit of one make run; reaching it makes the row invalid, never killed.
RUN_TIMEOUT="${MUTANT_TIMEOUT:-900}"
TARGETS_ALLOWED="test-arith test-biquad test-loader test-disc test-stages test-top"
MAX_WAIVED=2
export TMPDIR=/tmp

rows() { grep -v -e '^#' -e '^id	' -e '^[[:space:]]*$' "$TABLE"; }

# Every make run sees the mutant copy under all the benches' RTL folder names, and the model's
# vectors generated once for the run (they come from the model, not from the RTL).
make_vars() {
  local dir=$1 rtl=$2
  echo "BUILD=$dir RTL_DIR=$rtl TOP_RTL_DIR=$rtl BIQUAD_RTL_DIR=$rtl ARITH_RTL_DIR=$rtl" \
    "JOBS=$MAKE_JOBS VECTORS_DIR=$OUT/vectors VECTORS_REDUCED_DIR=$OUT/vectors_reduced" \
    "TOP_VECTORS=$OUT/vectors TOP_VECTORS_REDUCED=$OUT/vectors_reduced"
}

# Run-time failure of a bench: its $fatal (mismatch or cycle watchdog), an assertion, or a failed
# measurement. Build errors and time-outs are looked for first and are never a kill.
classify_failure() {
  local log=$1
  if grep -q -E 'Exiting due to|build failed|: error: |No rule to make target' "$log"; then
    echo "invalid build-error"
  elif grep -q -E '%Fatal|Assertion failed|watchdog|mismatch|^FAIL accuracy|^FAIL top:' "$log"; then
    echo "killed"
  else
    echo "invalid no-run-time-failure-found"
  fi
}

first_failure_line() {
  grep -m1 -E '%Fatal|%Error|watchdog|mismatch|^FAIL|Exiting due to|error:' "$1" \
    | cut -c1-160 || true
}

run_one() {
  local id=$1 row file line class old new target note dir rtl log start status detail
  row=$(rows | awk -F'\t' -v id="$id" '$1 == id')
  IFS=$'\t' read -r _ file line class old new target note <<<"$row"
  dir="$OUT/$id"; rtl="$dir/rtl"; log="$dir/run.log"
  rm -rf "$dir"; mkdir -p "$dir"; cp -r rtl "$rtl"; cp -r rtl "$dir/gold"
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
  elif [ "$target" = waived ]; then
    status=waived; detail=$note
  elif [ "$target" = equivalent ]; then
    status=equivalent; detail=""
    local proofs=(tests/shaper/mutants/"$id"_*.eqy) proof name
    [ -e "${proofs[0]}" ] || { status=invalid; detail="no tests/shaper/mutants/${id}_*.eqy"; }
    for proof in "${proofs[@]}"; do
      [ -e "$proof" ] || continue
      name=$(basename "$proof" .eqy)
      if (cd "$dir" && timeout "$RUN_TIMEOUT" eqy -f -d "eqy_$name" "$OLDPWD/$proof") \
        >>"$log" 2>&1 && grep -q 'DONE (PASS, rc=0)' "$dir/eqy_$name/logfile.txt"; then
        detail="$detail $name proved"
      elif grep -q 'DONE (FAIL' "$dir/eqy_$name/logfile.txt" 2>/dev/null; then
        status=survived; detail="$detail $name not equivalent"
      else
        status=invalid; detail="$detail $name did not finish"
      fi
    done
  else
    local rc=0
    # shellcheck disable=SC2046
    timeout "$RUN_TIMEOUT" make --no-print-directory "$target" $(make_vars "$dir" "$rtl") \
      >"$log" 2>&1 || rc=$?
    if [ $rc -eq 0 ]; then
      status=survived; detail="$target passed on the mutant"
    elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
      status=invalid; detail="time-out after ${RUN_TIMEOUT} s"
    else
      read -r status detail <<<"$(classify_failure "$log")"
      detail="${detail:+$detail: }$(first_failure_line "$log")"
    fi
  fi
  rm -rf "$dir/gold"
  printf '%s\t%s\t%s\t%s:%s\t%s\t%ss\t%s\n' "$status" "$id" "$class" "$file" "$line" "$target" \
    "$((SECONDS - start))" "$detail" >"$dir/result"
  echo "mutant $id: $status ($((SECONDS - start)) s)"
}

run_baseline() {
  local target=$1 dir="$OUT/baseline/$1" rc=0
  rm -rf "$dir"; mkdir -p "$dir"
  # shellcheck disable=SC2046
  timeout "$RUN_TIMEOUT" make --no-print-directory "$target" $(make_vars "$dir" rtl) \
    >"$dir/run.log" 2>&1 || rc=$?
  if [ $rc -eq 0 ]; then echo "baseline $target: passes on rtl/"
  else
    echo "baseline $target: FAILS on rtl/ (rc $rc), see $dir/run.log"
    echo fail >"$dir/failed"
  fi
}

if [ "${1:-}" = --one ]; then run_one "$2"; exit 0; fi
if [ "${1:-}" = --baseline ]; then run_baseline "$2"; exit 0; fi

for tool in make python3 verilator eqy yosys timeout; do
  command -v "$tool" >/dev/null || { echo "error: $tool not found on PATH" >&2; exit 1; }
done
[ -f "$TABLE" ] || { echo "error: $TABLE missing" >&2; exit 1; }

# The table itself: 30 rows, 15 control and 15 datapath, unique ids, known targets.
bad=0
[ "$(rows | wc -l)" -eq 30 ] || { echo "table: $(rows | wc -l) rows, expected 30"; bad=1; }
for class in control datapath; do
  count=$(rows | awk -F'\t' -v class=$class '$4 == class' | wc -l)
  [ "$count" -eq 15 ] || { echo "table: $count $class rows, expected 15"; bad=1; }
done
[ -z "$(rows | cut -f1 | sort | uniq -d)" ] || { echo "table: duplicate ids"; bad=1; }
while IFS=$'\t' read -r id file line class old new target note; do
  [ -n "$note" ] || { echo "table: $id has no note"; bad=1; }
  [ -f "$file" ] || { echo "table: $id: $file missing"; bad=1; }
  case " $TARGETS_ALLOWED equivalent waived " in
    *" $target "*) ;;
    *) echo "table: $id: unknown test '$target'"; bad=1 ;;
  esac
done < <(rows)
[ $bad -eq 0 ] || { echo "mutants: table malformed" >&2; exit 1; }

mkdir -p "$OUT"
# A bench failing on the unmutated RTL would kill every mutant for nothing: run each target first.
echo "mutants: model vectors into $OUT/vectors, then the unmutated baseline of every target"
make --no-print-directory vectors BUILD="$OUT" VECTORS_DIR="$OUT/vectors" \
  VECTORS_REDUCED_DIR="$OUT/vectors_reduced" >"$OUT/vectors.log" 2>&1 \
  || { tail -n 20 "$OUT/vectors.log"; echo "mutants: vector generation failed" >&2; exit 1; }
targets=$(rows | cut -f7 | grep '^test-' | sort -u)
printf '%s\n' $targets | xargs -P "$PARALLEL" -I{} "$0" --baseline {}
baseline_bad=""
for target in $targets; do
  [ ! -f "$OUT/baseline/$target/failed" ] || baseline_bad="$baseline_bad $target"
done

echo "mutants: running $(rows | wc -l) mutants, $PARALLEL at once"
rows | cut -f1 | xargs -P "$PARALLEL" -I{} "$0" --one {}

# One line per mutant, in table order; a row whose target fails unmutated cannot be a kill.
passed=0; failed=0; waived=0
while IFS=$'\t' read -r id _ _ _ _ _ target _; do
  result=$(cat "$OUT/$id/result" 2>/dev/null || printf 'invalid\t%s\tno result\n' "$id")
  status=${result%%$'\t'*}
  if [ "$status" = killed ] && [[ " $baseline_bad " == *" $target "* ]]; then
    result="invalid${result#killed} (baseline of $target fails)"; status=invalid
  fi
  echo "$result"
  case $status in
    killed | equivalent) passed=$((passed + 1)) ;;
    waived) waived=$((waived + 1)); passed=$((passed + 1)) ;;
    *) failed=$((failed + 1)) ;;
  esac
done < <(rows)
[ -z "$baseline_bad" ] || echo "mutants: baseline fails for:$baseline_bad"
if [ $waived -gt $MAX_WAIVED ]; then
  echo "mutants: $waived waived, at most $MAX_WAIVED allowed"
  failed=$((failed + waived - MAX_WAIVED))
fi
echo "mutants: $passed passed, $failed failed ($waived waived; killed and proved equivalent pass)"
[ $failed -eq 0 ] && [ -z "$baseline_bad" ]
