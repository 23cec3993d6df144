#!/usr/bin/env bash
# Builds and runs the Murphi models with Rumur; usage: model/run.sh BUILD_DIR
set -euo pipefail

build=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
limit=${MODEL_TIME_LIMIT:-300}
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  apt-get install -y rumur > "$build/install.log" 2>&1 ||
    { apt-get update > /dev/null 2>&1 && apt-get install -y rumur >> "$build/install.log" 2>&1; }
fi

failed=0
passed=0
for model in join_protocol seq_pipeline; do
  log="$build/$model.log"
  rumur --deadlock-detection stuck "$here/$model.m" --output "$build/$model.c"
  cc -O2 -mcx16 -o "$build/$model" "$build/$model.c" -lpthread
  start=$(date +%s)
  status=0
  timeout "$limit" "$build/$model" > "$log" 2>&1 || status=$?
  seconds=$(($(date +%s) - start))

  # A run passes only if it finished, found nothing and reached every cover
  verdict=pass
  if [ "$status" -eq 124 ]; then
    verdict="time-out after $limit s"
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$log"; then
    verdict="error, see $log"
  elif grep -q 'cover ".*" hit 0 times' "$log" || ! grep -q 'cover ".*" hit' "$log"; then
    verdict="a cover was not reached"
  fi
  states=$(grep -o '[0-9]* states, [0-9]* rules fired' "$log" | tail -1 || true)
  echo "$model: $verdict ($states, $seconds s)"
  if [ "$verdict" = pass ]; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
