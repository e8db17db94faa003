#!/usr/bin/env bash
# Writes the SRAM macro's LEF into the flow's work folder ($1) with the layer names of the
# platform's technology LEF: the kit's LEF of this macro names its layers m1..m4, sky130hd met1..met4.
set -euo pipefail
kit_lef="$PDK_ROOT/sky130A/libs.ref/sky130_sram_macros/lef/sram_1rw1r_32_256_8_sky130.lef"
work_lef="$1/macros/sram_1rw1r_32_256_8_sky130.lef"
[ -f "$kit_lef" ] || { echo "error: $kit_lef missing" >&2; exit 1; }
mkdir -p "$1/macros"
sed -E 's/^([[:space:]]*LAYER[[:space:]]+)m([1-4])([[:space:]]*;)/\1met\2\3/' "$kit_lef" >"$work_lef.tmp"
if grep -qE '^[[:space:]]*LAYER[[:space:]]+m[0-9]' "$work_lef.tmp"; then
  echo "error: a layer of $kit_lef was not renamed" >&2
  exit 1
fi
mv "$work_lef.tmp" "$work_lef"
