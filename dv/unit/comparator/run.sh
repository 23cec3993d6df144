#!/usr/bin/env bash
# Runs the comparator testbench in the simulator and in Verilator, on the real comparator
# and on the planted copy. Usage: run.sh BUILD_DIR [SEED]
set -uo pipefail

root=$(cd "$(dirname "$0")/../../.." && pwd)
build=$(mkdir -p "${1:?build folder}" && cd "$1" && pwd)
seed=${2:-1}
read -r -a sim <<<"${SIM:-$root/tools/sim.sh}"
here=dv/unit/comparator
status=0

cd "$root" || exit 1

run() {
  local name=$1
  shift
  if "$@" >"$build/$name.log" 2>&1; then
    echo "PASS $name"
  else
    echo "FAIL $name (see $build/$name.log)"
    status=1
  fi
}

# -O0 keeps the C++ build of the wide comparators short
verilate() {
  local dir=$1
  shift
  verilator --binary --assert --timing -CFLAGS -O0 -j "$(nproc)" --top-module tb -Mdir "$dir" \
    -o tb_comparator "$here/verilator_waiver.vlt" "$@" "$here/tb.sv"
}

if ! "$here/plant_stuck_cell.sh" "$build/planted"; then
  echo "FAIL plant_stuck_cell"
  status=1
fi

run sim_real "${sim[@]}" -f "$here/comparator.f" "$here/tb.sv" --top tb --seed "$seed"
run sim_planted "${sim[@]}" -f "$build/planted/comparator_planted.f" "$here/tb.sv" \
  --top tb --seed "$seed" +only_selftest +selftest_expect=fail

run verilator_real_build verilate "$build/verilator_real" -f "$here/comparator.f"
run verilator_real "$build/verilator_real/tb_comparator" "+verilator+seed+$seed"
run verilator_planted_build verilate "$build/verilator_planted" \
  -f "$build/planted/comparator_planted.f"
run verilator_planted "$build/verilator_planted/tb_comparator" "+verilator+seed+$seed" \
  +only_selftest +selftest_expect=fail

for log in sim_real sim_planted verilator_real verilator_planted; do
  line=$(grep -E '^comparator: [0-9]+ passed, [0-9]+ failed$' "$build/$log.log" || true)
  echo "$log: ${line:-no summary line}"
  [ -n "$line" ] || status=1
done

exit $status
