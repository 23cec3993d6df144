#!/usr/bin/env bash
# Builds and runs the Murphi models with Rumur; usage: model/run.sh BUILD_DIR
set -euo pipefail

build=${1:-build/model}
here=$(cd "$(dirname "$0")" && pwd)
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-1}
mkdir -p "$build"

if ! command -v rumur > /dev/null; then
  apt-get install -y rumur > "$build/install.log" 2>&1 ||
    { apt-get update > /dev/null 2>&1 && apt-get install -y rumur >> "$build/install.log" 2>&1; }
fi

# Each model is split on choices of its environment, one value each per run, and its covers
# count over all its runs. NAME=VALUE sets the constants NAME_FIRST and NAME_LAST, or NAME.
# The longest parts come first, so that MODEL_JOBS parallel runs finish together.
runs="seq_pipeline:OPEN_SIZE=3,VERDICT=1,CST_STARTS=0,STRAY_ACCESSES=0
      seq_pipeline:OPEN_SIZE=3,VERDICT=2,CST_STARTS=0,STRAY_ACCESSES=0
      seq_pipeline:OPEN_SIZE=2,VERDICT=1,CST_STARTS=0
      seq_pipeline:OPEN_SIZE=3,VERDICT=1,CST_STARTS=1,PLATFORM_RESETS=0,STRAY_ACCESSES=0
      seq_pipeline:OPEN_SIZE=3,VERDICT=2,CST_STARTS=1,PLATFORM_RESETS=0,STRAY_ACCESSES=0
      seq_pipeline:OPEN_SIZE=2,VERDICT=1,CST_STARTS=1,PLATFORM_RESETS=0,STRAY_ACCESSES=0
      join_protocol:FAULTY=0 join_protocol:FAULTY=1 join_protocol:FAULTY=2 join_protocol:FAULTY=3
      rb_epoch:EVENTS=1,IRREVOCABLE=1,LOCK_DROPS=0,BUS_ERRORS=0,STORES=2,READS=2,COMMITS=1
      rb_epoch:EVENTS=2,IRREVOCABLE=0,LOCK_DROPS=0,BUS_ERRORS=0,STORES=2,READS=2,COMMITS=2
      rb_epoch:EVENTS=1,IRREVOCABLE=0,LOCK_DROPS=0,BUS_ERRORS=1,STORES=2,READS=2,COMMITS=2
      rb_epoch:EVENTS=1,IRREVOCABLE=0,LOCK_DROPS=1,BUS_ERRORS=0,STORES=2,READS=2,COMMITS=1"

runs=${MODEL_RUNS:-$runs}

jobs=${MODEL_JOBS:-1}
rm -f "$build"/join_protocol.*.log "$build"/seq_pipeline.*.log "$build"/rb_epoch.*.log "$build"/*.result

# One part: build, run and judge, with its verdict line left in a result file
run_part() {
  local run=$1 model choices case_name source log set_ok choice name value start status
  local seconds processor states errors missed only_covers verdict
  model=${run%%:*}
  choices=${run#*:}
  case_name="$model.$(echo "$choices" | tr 'A-Z_,=' 'a-z-.-')"
  source="$build/$case_name.m"
  log="$build/$case_name.log"
  rm -f "$log"

  cp "$here/$model.m" "$source"
  set_ok=true
  for choice in ${choices//,/ }; do
    name=${choice%%=*}
    value=${choice#*=}
    if grep -q "^  ${name}_FIRST : " "$source"; then
      sed -i -e "s/^  ${name}_FIRST : .*;/  ${name}_FIRST : $value;/" \
        -e "s/^  ${name}_LAST : .*;/  ${name}_LAST : $value;/" "$source"
      [ "$(grep -c "^  ${name}_\(FIRST\|LAST\) : $value;" "$source")" -eq 2 ] || set_ok=false
    else
      sed -i -e "s/^  ${name} : .*;/  ${name} : $value;/" "$source"
      [ "$(grep -c "^  ${name} : $value;" "$source")" -eq 1 ] || set_ok=false
    fi
  done
  if ! $set_ok ||
    ! rumur --threads "$threads" --deadlock-detection stuck "$source" \
      --output "$build/$case_name.c" > "$build/$case_name.build.log" 2>&1 ||
    ! cc -O2 -mcx16 -o "$build/$case_name" "$build/$case_name.c" -lpthread \
      >> "$build/$case_name.build.log" 2>&1; then
    echo "$case_name: build error, see $build/$case_name.build.log" > "$build/$case_name.result"
    return
  fi

  # The limit is on processor time, so a loaded machine does not cut a run short
  start=$(date +%s)
  status=0
  TIMEFORMAT=%U
  { time (
    ulimit -t "$limit"
    timeout $((limit * 10)) "$build/$case_name" > "$log" 2>&1
  ); } 2> "$build/$case_name.time" || status=$?
  seconds=$(($(date +%s) - start))
  processor=$(grep -E '^[0-9.]+$' "$build/$case_name.time" | tail -1 || true)

  # A run passes only if it finished, found nothing and printed its count. Rumur counts a
  # cover that a part cannot reach as an error, and the covers are checked per model below.
  states=$(grep -o '[0-9]* states, [0-9]* rules fired in [0-9.]*s' "$log" | tail -1 || true)
  errors=$(sed -n 's/^[[:space:]]*\([0-9]*\) error(s) found\.$/\1/p' "$log" | tail -1)
  missed=$(grep -c '^[[:space:]]*cover ".*" not hit$' "$log" || true)
  only_covers=false
  if [ "$status" -eq 1 ] && [ -n "$errors" ] && [ "$errors" -eq "$missed" ] &&
    ! grep -q "error trace" "$log"; then
    only_covers=true
  fi
  verdict=pass
  if [ "$status" -eq 124 ] || [ "$status" -eq 137 ] || [ "$status" -eq 152 ]; then
    verdict="time-out after $limit s"
  elif ! $only_covers && { [ "$status" -ne 0 ] || ! grep -q "No error found" "$log"; }; then
    verdict="error, see $log"
  elif [ -z "$states" ]; then
    verdict="no state count in $log"
  fi
  echo "$case_name: $verdict (${states:-no count}, ${processor:-unknown} s processor, $seconds s wall," \
    "threads $threads)" > "$build/$case_name.result"
}

# Parts run MODEL_JOBS at a time, each under its own processor-time limit
for run in $runs; do
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n || true; done
  run_part "$run" &
done
wait

failed=0
passed=0
for run in $runs; do
  case_name="${run%%:*}.$(echo "${run#*:}" | tr 'A-Z_,=' 'a-z-.-')"
  if [ -f "$build/$case_name.result" ]; then
    cat "$build/$case_name.result"
    if grep -q ": pass (" "$build/$case_name.result"; then passed=$((passed + 1)); else failed=$((failed + 1)); fi
  else
    echo "$case_name: no result"
    failed=$((failed + 1))
  fi
done

# Every cover of a model must be hit in one of its runs
for model in $(for run in $runs; do echo "${run%%:*}"; done | sort -u); do
  while IFS= read -r cover; do
    hits=$(cat "$build/$model".*.log 2>/dev/null |
      sed -n "s/^[[:space:]]*cover \"$cover\" hit \([0-9]*\) times$/\1/p" |
      awk '{ total += $1 } END { print total + 0 }')
    if [ "$hits" -eq 0 ]; then
      echo "$model: cover \"$cover\" not reached"
      failed=$((failed + 1))
    fi
  done < <(sed -n 's/^cover "\(.*\)"$/\1/p' "$here/$model.m")
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
