#!/usr/bin/env bash
# Top-level tests on a frame netlist from unknown values; words: netlist, build folder, test filter
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$(realpath "${1:?frame netlist}")
build=$(realpath -m "${2:-$root/build/gatesim}")
filter=${3:-^top_(pair_traffic|triple_join)$}
cells=${FLOW_HOME:?FLOW_HOME must point to the flow scripts}/platforms/asap7/verilog/stdcell
[ -f "$netlist" ] || { echo "missing netlist: $netlist" >&2; exit 1; }
mkdir -p "$build"

# The kit's functional cell models with their timing checks off, then the netlist and the check
{
  echo "-nospecify"
  echo "+define+PDL_NETLIST"
  echo "$root/rtl/pdl_pkg.sv"
  echo "$root/rtl/pdl_seq_pkg.sv"
  for model in "$cells"/*RVT*.v "$cells/empty.v"; do
    echo "$model"
  done
  echo "$netlist"
  echo "$root/dv/gate/pdl_frame_known_checker.sv"
  echo "$root/dv/gate/pdl_frame_known_bind.sv"
} >"$build/frame_gate.f"

cd "$root"
rm -rf "$build"/top_*
python3 dv/run_tests.py --sim tools/sim.sh --rtl "$build/frame_gate.f" --build "$build" \
  --filter "$filter" --jobs 1

# A run whose known-output check never counted an edge did not check anything
runs=0
for log in "$build"/top_*/sim.log; do
  [ -f "$log" ] || continue
  runs=$((runs + 1))
  grep -Eq '^KNOWN CHECK edges=[1-9]' "$log" || { echo "no known-output check in $log" >&2; exit 1; }
done
[ "$runs" -gt 0 ] || { echo "no gate-level run" >&2; exit 1; }
echo "known-output check ran in $runs runs"
