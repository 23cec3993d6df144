#!/usr/bin/env bash
# Synthesis of the whole frame at the slow ASAP7 corner; reports go to the build folder
set -euo pipefail
build=${1:-build/synth}
mkdir -p "$build"
rm -f "$build"/*.rpt "$build"/timing_summary.txt "$build"/pdl_frame_synth.v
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
gatesyn --run-record "$build/run.json" "$(dirname "$0")/synth.tcl" \
  "$build" rtl/pdl_frame.f syn/pdl_frame.sdc "${libs[@]}" 2>&1 | tee "$build/synth.log"
