#!/usr/bin/env bash
# Lists the run-time statement lines of a block's RTL (the files of rtl/opah_<block>.f), splits
# them into control and datapath, and draws 15 of each with a fixed seed text. Run once per block;
# tests/<block>/mutants/mutants.tsv is built on its output and names the seed text.
set -euo pipefail
cd "$(dirname "$0")/../.."
usage() { echo "usage: $0 BLOCK list | $0 BLOCK draw 'SEED TEXT'" >&2; exit 2; }
BLOCK=${1:-}
[ -f "rtl/opah_$BLOCK.f" ] || usage
SEED_TEXT=${3:-}
PICKS=15

# Candidates: assign statements, non-blocking and blocking assignments, and procedural if /
# else-if conditions. Left out: comments, declarations, ports, `end`, the constant functions and
# generate conditions and enum members (elaboration-time shape, not run-time logic), the house
# reset branch `if (!rst_n)`, the `unused_*` lint sinks (no function to break), and a first line
# with no operand after its `=` (the statement continues below).
# Class: every line of the arithmetic leaves (booth_pp, csa_3to2, csa_tree) is datapath; elsewhere
# a condition is control, and an assignment is control when its target names a flag, enable,
# counter or state bit (CONTROL_RE) and no sample, level or coefficient (DATAPATH_RE), datapath
# otherwise: it carries a sample, coefficient, level or sum.
CONTROL_RE='valid|swap|ovr|sat|busy|error|accept|take|load|commit|refused|bad|count'
CONTROL_RE+='|armed|fire|rearm|update|clamp|pulse|sticky|meta|rst_sync|negative'
DATAPATH_RE='data|_sample_|level|shadow|chain'
list_candidates() {
  # In name order, as the shaper's draw listed rtl/*.sv: the order of the lines decides the draw.
  for file in $(sed 's|^|rtl/|' "rtl/opah_$BLOCK.f" | LC_ALL=C sort); do
    awk -v file="$file" -v control_re="$CONTROL_RE" -v datapath_re="$DATAPATH_RE" '
      /^[[:space:]]*function[[:space:]]/ { in_function = 1 }
      /^[[:space:]]*endfunction/ { in_function = 0; next }
      in_function { next }
      {
        text = $0
        sub(/\/\/.*/, "", text)
        if (text ~ /^[[:space:]]*$/) next
        declaration = "localparam|parameter|logic|input|output|typedef|module|for|function"
        if (text ~ ("^[[:space:]]*(" declaration ")[[:space:]]")) next
        if (text ~ /begin[[:space:]]*:/) next
        if (text ~ /if[[:space:]]*\(!rst_n\)/) next
        if (text ~ /^[[:space:]]*[A-Z][A-Z0-9_]*[[:space:]]*=/) next
        if (text ~ /=[[:space:]]*[{(]?[[:space:]]*$/) next
        kind = ""
        if (text ~ /^[[:space:]]*(end[[:space:]]+else[[:space:]]+)?if[[:space:]]*\(/) kind = "cond"
        else if (text ~ /^[[:space:]]*assign[[:space:]]/) kind = "assign"
        else if (text ~ /^[[:space:]]*[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*[[:space:]]*<?=[^=]/)
          kind = "assign"
        if (kind == "") next
        target = text
        sub(/^[[:space:]]*assign[[:space:]]+/, "", target)
        sub(/[[:space:]]*<?=.*/, "", target)
        if (kind == "assign" && target ~ /^unused_/) next
        if (file ~ /opah_(booth_pp|csa_3to2|csa_tree)\.sv$/) class = "datapath"
        else if (kind == "cond" || (target ~ control_re && target !~ datapath_re)) class = "control"
        else class = "datapath"
        line = $0
        sub(/^[[:space:]]+/, "", line)
        printf "%s\t%d\t%s\t%s\n", file, FNR, class, line
      }' "$file"
  done
}

case "${2:-}" in
  list) list_candidates ;;
  draw)
    [ -n "$SEED_TEXT" ] || usage
    candidates=$(list_candidates)
    for class in control datapath; do
      count=$(grep -c -P "\t${class}\t" <<<"$candidates")
      echo "# ${class}: ${count} candidate lines, seed text '${SEED_TEXT}'"
      grep -P "\t${class}\t" <<<"$candidates" \
        | shuf -n "$PICKS" --random-source=<(yes "$SEED_TEXT")
    done
    ;;
  *) usage ;;
esac
