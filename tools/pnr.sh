#!/usr/bin/env bash
# Synthesis, flat layout and equivalence of pdl_frame; words: build folder, steps
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
build=$(realpath -m "${1:-$root/build/pnr}")
steps=${2:-synth layout equiv}
top=pdl_frame
cd "$root"

source "$root/tools/asap7_libs.sh"
lib_words=()
for lib in "${libs[@]}"; do
  lib_words+=(--lib "$lib")
done

synth=$build/synth
flow=$build/flow
equiv=$build/equiv
mkdir -p "$build"

# Synthesis with the frame's constraints, and the stages and reference that eqcheck reads
if [[ " $steps " == *" synth "* ]]; then
  rm -rf "$synth"
  mkdir -p "$synth"
  start=$(date +%s)
  gatesyn --run-record "$synth/run.json" --top "$top" "${lib_words[@]}" \
    --sdc syn/pdl_frame.sdc --threads "${PNR_THREADS:-4}" --same-polarity \
    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' --dont-use 'SDF*' --dont-use 'ICG*' \
    --stages "$synth/stages" --stat "$synth/cells.rpt" -o "$synth/$top.v" \
    -f rtl/pdl_frame.f >"$synth/synth.log" 2>&1 || { tail -20 "$synth/synth.log"; exit 1; }
  gatesyn ref --top "$top" "${lib_words[@]}" --findings "$synth/ref_findings.txt" \
    -o "$synth/ref.v" -f rtl/pdl_frame.f >"$synth/ref.log" 2>&1 || { tail -20 "$synth/ref.log"; exit 1; }
  echo "synth_seconds $(($(date +%s) - start))" >"$synth/time.txt"
fi

# Stock flow with laypnr in OpenROAD's place
if [[ " $steps " == *" layout "* ]]; then
  [ -f "$synth/$top.v" ] || { echo "no synthesized netlist: $synth/$top.v" >&2; exit 1; }
  rm -rf "$flow"
  mkdir -p "$flow"
  start=$(date +%s)
  make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/pnr/config.mk" \
    SYNTH_NETLIST_FILES="$synth/$top.v" WORK_HOME="$flow" \
    NUM_CORES="${PNR_THREADS:-4}" OPENROAD_EXE="$(command -v laypnr)" PNR_ALIGN_VIRTUAL_CLOCKS=1 finish \
    >"$flow/flow.log" 2>&1 || { tail -30 "$flow/flow.log"; exit 1; }
  echo "layout_seconds $(($(date +%s) - start))" >"$flow/time.txt"
fi

# Routed netlist against the RTL, run in its own folder with the inputs one below
if [[ " $steps " == *" equiv "* ]]; then
  rm -rf "$equiv"
  mkdir -p "$equiv/in"
  routed=$flow/results/asap7/$top/base/6_final.v
  [ -f "$routed" ] || { echo "no routed netlist: $routed" >&2; exit 1; }
  cp "$routed" "$equiv/in/net.v"
  cp "$synth/ref.v" "$synth/ref.v.boxes" "$equiv/in/"
  cp -r "$synth/stages" "$equiv/in/stages"
  equiv_libs=()
  for lib in "${libs[@]}"; do
    cp "$lib" "$equiv/in/"
    equiv_libs+=("'in/$(basename "$lib")'")
  done
  {
    echo "input_paths:"
    echo "  - ['in/ref.v', 'in/ref.v.boxes']"
    echo "  - ['in/net.v', 'in/ref.v.boxes']"
    echo "verilog_design1_top: '$top'"
    echo "verilog_design2_top: '$top'"
    echo "liberty_files: [$(IFS=,; echo "${equiv_libs[*]}" | sed 's/,/, /g')]"
    echo "mode: replace"
    echo "golden_x: free"
    echo "coarse_cells: true"
    echo "clock: ['clk_i']"
    echo "hints: ['in/stages']"
    echo "budget_wall_s: ${EQUIV_WALL_S:-1800}"
    echo "report_json: 'report.json'"
  } >"$equiv/job.yaml"
  start=$(date +%s)
  set +e
  (cd "$equiv" && eqcheck --config job.yaml >equiv.log 2>&1)
  code=$?
  set -e
  echo "equiv_exit $code" >"$equiv/result.txt"
  echo "equiv_seconds $(($(date +%s) - start))" >>"$equiv/result.txt"
  tail -5 "$equiv/equiv.log"
  [ "$code" -eq 0 ] || { echo "equivalence of $top failed with exit $code" >&2; exit 1; }
fi
