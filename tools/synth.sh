#!/usr/bin/env bash
# Synthesis of the whole frame at the slow ASAP7 corner; reports go to the build folder
set -euo pipefail
build=${1:-build/synth}
mkdir -p "$build"
rm -f "$build"/*.rpt "$build"/timing_summary.txt "$build"/pdl_frame_synth.v
source "$(dirname "$0")/asap7_libs.sh"
gatesyn --run-record "$build/run.json" "$(dirname "$0")/synth.tcl" \
  "$build" rtl/pdl_frame.f syn/pdl_frame.sdc "${libs[@]}" 2>&1 | tee "$build/synth.log"
