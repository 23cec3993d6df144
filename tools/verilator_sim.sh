#!/usr/bin/env bash
# Verilator in place of the simulator wrapper, with line, branch and covergroup coverage
set -euo pipefail

build_root=${VERILATOR_SIM_BUILD:?set VERILATOR_SIM_BUILD to a build folder}
coverage_dir=${VERILATOR_SIM_COVERAGE:-}

lists=()
top=""
seed=1
plusargs=()
defines=()
random_init=0
test_name=""

# Simulator words
while [ $# -gt 0 ]; do
  case "$1" in
    -f)
      lists+=("$2")
      shift 2
      ;;
    --top)
      top=$2
      shift 2
      ;;
    --seed)
      seed=$2
      shift 2
      ;;
    --two-state=random:*)
      random_init=1
      shift
      ;;
    --two-state-module)
      shift 2
      ;;
    +define+*)
      defines+=("$1")
      shift
      ;;
    +TEST=*)
      test_name=${1#+TEST=}
      plusargs+=("$1")
      shift
      ;;
    +*)
      plusargs+=("$1")
      shift
      ;;
    *)
      echo "verilator_sim: unknown word '$1'" >&2
      exit 2
      ;;
  esac
done

if [ -z "$top" ] || [ ${#lists[@]} -eq 0 ]; then
  echo "verilator_sim: a file list (-f) and a top (--top) are needed" >&2
  exit 2
fi

# Every source file and include folder named by a list, nested lists included
sources() {
  local list=$1 word
  echo "$list"
  while read -r word; do
    case "$word" in
      "" | //*) ;;
      -f) ;;
      +incdir+*) find "${word#+incdir+}" -type f | sort ;;
      *.f) sources "$word" ;;
      *) echo "$word" ;;
    esac
  done < <(tr -s ' \t' '\n\n' < "$list")
}

# Files without a time unit (the RTL) take the testbench's 1 ns with 1 ps precision.
# Random initial state is built in always and chosen at run time, so one
# binary serves both kinds of run. Without the run-time option every
# variable starts at zero.
# The C++ is built without optimization. On a loaded machine the optimized build had compiled
# 27 of about 190 objects after 15 minutes, while this one takes about 3 minutes in all, and
# a run still takes seconds.
build_flags=(--binary --assert --timing --coverage-line --coverage-user
  --x-assign unique --x-initial unique --timescale 1ns/1ps -CFLAGS -O0
  -Wno-fatal -Wno-lint -Wno-style -Wno-TIMESCALEMOD -Wno-ZERODLY)
# Defines are build words, so each set of them gets a build of its own
build_flags+=("${defines[@]}")

# A pinned key keeps every run of a regression on one build while the
# sources are being edited. A run with defines needs a build of its own, so
# it does not take the pinned one.
key=""
pinned=0
if [ ${#defines[@]} -eq 0 ] && [ -n "${VERILATOR_SIM_KEY:-}" ]; then
  key=$VERILATOR_SIM_KEY
  pinned=1
fi
[ -n "$key" ] || key=$(
  {
    verilator --version
    echo "$top ${build_flags[*]}"
    for list in "${lists[@]}"; do
      sources "$list"
    done | sort -u | while read -r file; do
      echo "$file"
      cat "$file"
    done
  } | sha1sum | cut -c1-16
)
dir=$build_root/$key
mkdir -p "$dir"

# Build once per source set
(
  flock 9
  if [ ! -x "$dir/sim" ] && [ "$pinned" = 1 ]; then
    echo "verilator_sim: no build for key $key" >&2
    exit 1
  fi
  if [ ! -x "$dir/sim" ]; then
    list_words=()
    for list in "${lists[@]}"; do
      list_words+=(-f "$list")
    done
    start=$(date +%s)
    if ! verilator "${build_flags[@]}" --top-module "$top" "${list_words[@]}" \
      --Mdir "$dir/obj" -j "$(nproc)" -o ../sim >"$dir/build.log" 2>&1; then
      tail -40 "$dir/build.log" >&2
      echo "verilator_sim: build failed, see $dir/build.log" >&2
      exit 1
    fi
    echo $(($(date +%s) - start)) >"$dir/build_seconds"
  fi
) 9>"$dir.lock"

if [ -n "${VERILATOR_SIM_BUILD_ONLY:-}" ]; then
  echo "VERILATOR_SIM_KEY=$key"
  exit 0
fi

run_words=("+verilator+seed+$seed")
if [ "$random_init" = 1 ]; then
  run_words+=("+verilator+rand+reset+2")
fi
if [ -n "$coverage_dir" ]; then
  mkdir -p "$coverage_dir"
  run_words+=("+verilator+coverage+file+$coverage_dir/${test_name:-$top}_s$seed.dat")
fi

exec "$dir/sim" "${run_words[@]}" "${plusargs[@]}"
