#!/usr/bin/env bash
# Protocol model runs

set -u

root=$(cd "$(dirname "$0")/.." && pwd)
out=${MODEL_BUILD_DIR:-$root/build/model}
limit=${MODEL_TIME_LIMIT:-300}
threads=${MODEL_THREADS:-2}
passed=0
failed=0

# Check the tools first
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (rumur comes from the Debian package rumur)"
    echo "0 passed, 1 failed"
    exit 1
  fi
done
mkdir -p "$out"

# Run one configuration: name, model file, expected result, constant settings.
# The expected result is "pass" or the text of the property that must fail.
check() {
  local name=$1 model=$2 expect=$3
  shift 3
  local source=$out/$name.m
  local log=$out/$name.log
  local setting key value start rc elapsed states
  local run_threads=$threads

  # Apply the constant settings
  if ! cp "$root/model/$model" "$source"; then
    echo "model $name: FAIL, model/$model is missing"
    failed=$((failed + 1))
    return
  fi
  for setting in "$@"; do
    key=${setting%%=*}
    value=${setting#*=}
    if ! grep -q "^  $key: " "$source"; then
      echo "model $name: FAIL, $model has no constant $key"
      failed=$((failed + 1))
      return
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$source"
  done

  # Generate and build the checker
  # Find counterexamples on one thread so that the shortest one is reported
  if [ "$expect" != pass ]; then
    run_threads=1
  fi
  echo "model $name: generating from $model ${*:-}"
  if ! rumur --threads "$run_threads" --output "$out/$name.c" "$source" >"$out/$name.rumur.log" 2>&1; then
    cat "$out/$name.rumur.log"
    echo "model $name: FAIL, rumur rejected the model"
    failed=$((failed + 1))
    return
  fi
  if ! cc -std=c11 -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >"$out/$name.cc.log" 2>&1; then
    cat "$out/$name.cc.log"
    echo "model $name: FAIL, the checker did not compile"
    failed=$((failed + 1))
    return
  fi

  # Run the checker under the time limit
  echo "model $name: checking, limit $limit s, expecting ${expect}"
  start=$(date +%s)
  timeout "$limit" "$out/$name" >"$log" 2>&1
  rc=$?
  elapsed=$(($(date +%s) - start))
  states=$(grep -E '^[[:space:]]+[0-9]+ states, ' "$log" | awk '{print $1}')

  if [ "$rc" -eq 124 ]; then
    echo "model $name: FAIL, time-out after $elapsed s (log $log)"
    failed=$((failed + 1))
  elif [ "$expect" = pass ]; then
    if [ "$rc" -eq 0 ] && grep -q "No error found" "$log"; then
      echo "model $name: pass, ${states:-?} states in $elapsed s"
      passed=$((passed + 1))
    else
      grep -A3 "error trace for the error" "$log" | head -4
      echo "model $name: FAIL, property violated or checker error (log $log)"
      failed=$((failed + 1))
    fi
  else
    if [ "$rc" -ne 0 ] && grep -A3 "error trace for the error" "$log" | grep -qF "$expect"; then
      echo "model $name: pass, counterexample found as expected in $elapsed s"
      passed=$((passed + 1))
    else
      grep -A3 "error trace for the error" "$log" | head -4
      echo "model $name: FAIL, expected a counterexample for \"$expect\" (log $log)"
      failed=$((failed + 1))
    fi
  fi
}

# Host line protocol, adopted rules
check host_line host_line.m pass

# Counterexamples under the earlier rules
check host_line_cx_fill_close host_line.m "a clean line equals its durable copy" \
  CLEAN_REFUSES_FILL=false CLOSE_SETS_REDIRTY=false
check host_line_cx_merge_cas host_line.m "a clean line equals its durable copy" \
  MERGE_KEEPS_DIRTY_ON_FAIL=false MERGE_RECHECKS_MAP=false
check host_line_cx_drop host_line.m "a clean line equals its durable copy" \
  GC_CLEANS_DIRTY=false DROP_WAITS_FOR_CLEAN=false
check host_line_cx_drop_after_flush host_line.m "the durable copy is never older than the last flush" \
  GC_CLEANS_DIRTY=false DROP_WAITS_FOR_CLEAN=false DROP_SKIPS_CLEANING=true
check host_line_cx_fill_snapshot host_line.m "every host read would return the latest acknowledged write" \
  FILL_COMMIT_SNAPSHOT=false
check host_line_cx_unpin host_line.m "GC copied a line with no data" \
  PIN_UNTIL_CAS=false

# The rules before the GC cleaned fully dirty frames itself
check host_line_evictor_cleans host_line.m pass GC_CLEANS_DIRTY=false

# Directory pipeline, all operations on two frames, replacement with three
# frames, and two sets of one way
check dir_pipe dir_pipe.m pass
check dir_pipe_replace dir_pipe.m pass NUM_TAGS=3 GC_OPS=false
check dir_pipe_two_sets dir_pipe.m pass NUM_WAYS=1 NUM_SETS=2 NUM_TAGS=1 GC_OPS=false FILL_OPS=false

# Counterexamples with a bypass source removed
check dir_pipe_cx_read dir_pipe.m "pipelined result differs" BYPASS_WRITE_BACK_INTO_READ=false
check dir_pipe_cx_held dir_pipe.m "pipelined result differs" BYPASS_HELD_INTO_READ=false
check dir_pipe_cx_compare dir_pipe.m "pipelined result differs" BYPASS_INTO_COMPARE=false
check dir_pipe_cx_set dir_pipe.m "pipelined result differs" \
  NUM_WAYS=1 NUM_SETS=2 NUM_TAGS=1 GC_OPS=false FILL_OPS=false BYPASS_MATCHES_SET=false

# Mapping cache, miss registers and write-back buffer
check map_cache map_cache.m pass

# Counterexamples with one ordering rule removed
check map_cache_cx_replay_order map_cache.m "a lookup returns the latest update before it" \
  REPLAY_IN_ARRIVAL_ORDER=false
check map_cache_cx_new_op map_cache.m "a lookup returns the latest update before it" \
  NEW_OPS_PARK_BEHIND_REPLAYS=false
check map_cache_cx_buffer map_cache.m "a lookup returns the latest update before it" \
  MATCH_WRITE_BACK_BUFFER=false
check map_cache_cx_install map_cache.m "an operation executes on a slot without its line" \
  INSTALL_AFTER_REPLAYS=false

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
