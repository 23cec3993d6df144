#!/usr/bin/env bash
# Netlists of the fault-simulated units, each synthesized on its own at the slow ASAP7 corner
set -euo pipefail
build=${1:-build/faultsim/netlist}
shift || true
units=("$@")
if [ ${#units[@]} -eq 0 ]; then
  units=(pdl_compare_matrix pdl_voter pdl_sequencer pdl_firewall pdl_fw_stage)
fi
mkdir -p "$build"
lib_dir=${FLOW_HOME:?FLOW_HOME must point to the flow scripts}/platforms/asap7/lib/NLDM
libs=(
  "$lib_dir/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib"
  "$lib_dir/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz"
  "$lib_dir/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz"
  "$lib_dir/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz"
)
for lib in "${libs[@]}"; do
  [ -f "$lib" ] || { echo "missing liberty file: $lib" >&2; exit 1; }
done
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
