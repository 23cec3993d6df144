#!/usr/bin/env bash
# Simulator wrapper: takes the words of a simulation run and runs it
set -euo pipefail

# RTL files carry no time unit, so they get the testbench's 1 ns with 1 ps precision
words=(--timescale 1ns/1ps)

# With SIM_CACHE set, a build is kept there and reused by every run of the same sources
if [ -n "${SIM_CACHE:-}" ]; then
  mkdir -p "$SIM_CACHE"
  words+=(--cache "$(cd "$SIM_CACHE" && pwd)")
fi

exec poppy sim "${words[@]}" "$@"
