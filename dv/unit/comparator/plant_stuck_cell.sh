#!/usr/bin/env bash
# Deliberate test bug: copies pdl_comparator.sv into a build folder with the leaf cell of
# bit 5 stuck at equal, for the self-test to find. Usage: plant_stuck_cell.sh BUILD_DIR
set -euo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
out=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)

# The complement rail of bit 5 is taken from the first side, so bit 5 never mismatches
bit5="(PADDED_W'(1) << 5)"
healthy='assign leaf_complement = ~(second_padded ^ phase_word);'
mixed="(second_padded \\& ~$bit5) | (first_padded \\& $bit5)"
stuck="assign leaf_complement = ~(($mixed) ^ phase_word);"
sed "s/$healthy/$stuck/" "$root/rtl/pdl_comparator.sv" >"$out/pdl_comparator.sv"

if ! grep -qF "(first_padded & $bit5)" "$out/pdl_comparator.sv"; then
  echo "plant_stuck_cell: leaf line not found in rtl/pdl_comparator.sv, nothing planted" >&2
  exit 1
fi

# The bound checker would flag the stuck cell before the self-test does, so it stays out
sed -e "s#^rtl/pdl_comparator.sv\$#$out/pdl_comparator.sv#" -e '/^dv\/checkers\//d' \
  "$root/dv/unit/comparator/comparator.f" >"$out/comparator_planted.f"

if ! grep -q "^$out/pdl_comparator.sv\$" "$out/comparator_planted.f"; then
  echo "plant_stuck_cell: rtl/pdl_comparator.sv missing from comparator.f" >&2
  exit 1
fi
