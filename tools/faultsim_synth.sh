#!/usr/bin/env bash
# Netlists of the fault-simulated units, each synthesized on its own at the slow ASAP7 corner
set -euo pipefail
build=${1:-build/faultsim/netlist}
shift || true
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(pdl_compare_matrix pdl_voter pdl_sequencer pdl_firewall pdl_fw_stage pdl_error_gate)
fi
mkdir -p "$build"
source "$(dirname "$0")/asap7_libs.sh"
printf '%s\n' "${libs[@]}" > "$build/liberty.txt"

# Same period as the frame's clock
for unit in "${units[@]}"; do
  gatesyn --run-record "$build/$unit.json" "$(dirname "$0")/faultsim_synth.tcl" \
    "$build" "$unit" rtl/pdl_frame.f 1667 "${libs[@]}" > "$build/$unit.log" 2>&1 || {
    tail -20 "$build/$unit.log" >&2
    echo "synthesis of $unit failed" >&2
    exit 1
  }
  [ -s "$build/$unit.v" ] || { echo "no netlist for $unit" >&2; exit 1; }
done
