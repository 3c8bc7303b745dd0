#!/usr/bin/env bash
# Map cache protocol models
set -u

root=$(cd "$(dirname "$0")/.." && pwd)
build=${MODEL_BUILD_DIR:-$root/build/model}
limit_seconds=300
retry_seconds=60

# Check tools
for tool in rumur cc timeout; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "model: $tool not found (install the rumur package and a C compiler)" >&2
    exit 2
  fi
done
mkdir -p "$build"

passed=0
failed=0

# Build one variant: name, source model, then KEY=VALUE constant overrides
build_variant() {
  local name=$1 source=$2
  shift 2
  cp "$root/model/$source" "$build/$name.m"
  local pair key value
  for pair in "$@"; do
    key=${pair%%=*}
    value=${pair#*=}
    if ! grep -q "^  $key: " "$build/$name.m"; then
      echo "model: $source has no constant $key" >&2
      return 1
    fi
    sed -i "s/^\(  $key: \).*;/\1$value;/" "$build/$name.m"
  done
  rumur --quiet --deadlock-detection stuck --output "$build/$name.c" "$build/$name.m" \
    || return 1
  cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread || return 1
}

states_of() {
  sed -n 's/^[[:space:]]*\([0-9]*\) states, .*/\1/p' "$1" | tail -1
}

# Run a variant that must finish clean within the time left to its model
expect_clean() {
  local name=$1 seconds=$2
  shift 2
  local log=$build/$name.log status states began elapsed
  if ! build_variant "$name" "$@"; then
    echo "  $name: FAIL (build)"
    failed=$((failed + 1))
    return 1
  fi
  began=$(date +%s)
  timeout "$seconds" "$build/$name" >"$log" 2>&1
  status=$?
  elapsed=$(($(date +%s) - began))
  states=$(states_of "$log")
  if [ "$status" -eq 124 ]; then
    echo "  $name: FAIL (time limit, ${states:-?} states so far)"
  elif [ "$status" -ne 0 ] || ! grep -q "No error found" "$log"; then
    echo "  $name: FAIL (${states:-?} states): $(grep -A2 'error trace for' "$log" | tail -1 | sed 's/^[[:space:]]*//')"
  else
    echo "  $name: pass, $states states in $elapsed s"
    passed=$((passed + 1))
    total_states=$((total_states + states))
    return 0
  fi
  failed=$((failed + 1))
  return 1
}

# Run a variant with one design rule cleared, which must hit the named error
expect_error() {
  local name=$1 message=$2
  shift 2
  local log=$build/$name.log status
  if ! build_variant "$name" "$@"; then
    echo "  $name: FAIL (build)"
    failed=$((failed + 1))
    return
  fi
  timeout "$retry_seconds" "$build/$name" >"$log" 2>&1
  status=$?
  if [ "$status" -ne 124 ] && grep -A2 "error trace for" "$log" | grep -q "$message"; then
    echo "  $name: counterexample found as expected ($message)"
    passed=$((passed + 1))
  else
    echo "  $name: FAIL (expected \"$message\", status $status)"
    failed=$((failed + 1))
  fi
}

# Stimulus profiles of the message model
msg_order="HOST_LBA_MASK=3 WRITE_BUDGET=2 TRIM_BUDGET=1 READ_BUDGET=2 GC_BUDGET=0 CLEAN_BUDGET=0 READ_ERROR_BUDGET=0 WRITE_ERROR_BUDGET=0"
msg_gc="HOST_LBA_MASK=3 WRITE_BUDGET=2 TRIM_BUDGET=1 READ_BUDGET=1 GC_BUDGET=1 CLEAN_BUDGET=0 READ_ERROR_BUDGET=0 WRITE_ERROR_BUDGET=0"
msg_evict="HOST_LBA_MASK=21 WRITE_BUDGET=1 TRIM_BUDGET=0 READ_BUDGET=4 GC_BUDGET=0 CLEAN_BUDGET=1 READ_ERROR_BUDGET=0 WRITE_ERROR_BUDGET=0"
msg_clean="HOST_LBA_MASK=21 WRITE_BUDGET=2 TRIM_BUDGET=0 READ_BUDGET=2 GC_BUDGET=0 CLEAN_BUDGET=1 READ_ERROR_BUDGET=0 WRITE_ERROR_BUDGET=0"
msg_errors="HOST_LBA_MASK=21 WRITE_BUDGET=1 TRIM_BUDGET=0 READ_BUDGET=3 GC_BUDGET=0 CLEAN_BUDGET=0 READ_ERROR_BUDGET=1 WRITE_ERROR_BUDGET=1"

# Run every profile of one model inside its time limit
run_model() {
  local model=$1 source=$2
  shift 2
  local start now left profile ok=1
  total_states=0
  start=$(date +%s)
  echo "model: $model"
  for profile in "$@"; do
    now=$(date +%s)
    left=$((limit_seconds - (now - start)))
    if [ "$left" -le 0 ]; then
      echo "  ${model}_$profile: FAIL (model past ${limit_seconds} s)"
      failed=$((failed + 1))
      ok=0
      continue
    fi
    local overrides_name="${model}_$profile"
    local overrides=${!overrides_name:-}
    # shellcheck disable=SC2086
    expect_clean "${model}_$profile" "$left" "$source" $overrides || ok=0
  done
  now=$(date +%s)
  if [ "$ok" -eq 1 ]; then
    echo "model: $model verdict PASS, $total_states states in $((now - start)) s"
  else
    echo "model: $model verdict FAIL after $((now - start)) s"
  fi
}

pipe_default=""

run_model msg l2p_msg.m order gc evict clean errors
run_model pipe mapc_pipe.m default

# Each design rule cleared must bring back its counterexample
echo "model: counterexamples with one rule cleared"
# shellcheck disable=SC2086
{
  expect_error msg_no_retire_order "window answer is not the youngest" l2p_msg.m $msg_order RULE_RETIRE_IN_ORDER=false
  expect_error msg_no_write_wait "window answer is not the youngest" l2p_msg.m $msg_order RULE_WRITE_WAITS_TRIM=false
  expect_error msg_no_mshr_first "differs from the acceptance-order reference" l2p_msg.m $msg_order RULE_MSHR_BEFORE_HIT=false
  expect_error msg_no_way_lock "replay found its line evicted" l2p_msg.m $msg_evict RULE_REPLAY_WAY_LOCK=false
  expect_error msg_no_wb_merge "one write-back entry per line" l2p_msg.m $msg_clean RULE_WB_MERGE=false
  expect_error msg_no_read_retry "ends at its last host write" l2p_msg.m $msg_errors RULE_READ_ERROR_RETRY=false
  expect_error msg_no_write_retry "owner copy holds every applied update" l2p_msg.m $msg_errors RULE_WRITE_ERROR_RETRY=false
  expect_error pipe_no_mshr_first "differs from the acceptance-order reference" mapc_pipe.m RULE_MSHR_BEFORE_HIT=false
  expect_error pipe_no_way_lock "replay found its line evicted" mapc_pipe.m RULE_REPLAY_WAY_LOCK=false
  expect_error pipe_no_wb_merge "one write-back entry per line" mapc_pipe.m RULE_WB_MERGE=false
  expect_error pipe_no_wb_stall "write-back buffer overflow" mapc_pipe.m RULE_WB_STALL=false
  expect_error pipe_no_tag_forward "replay found its line evicted" mapc_pipe.m RULE_TAG_FORWARD=false
  expect_error pipe_no_late_free "every request answered at rest" mapc_pipe.m RULE_MSHR_FREE_LATE=false
  expect_error pipe_no_reserve "MSHR overflow" mapc_pipe.m RULE_ISSUE_RESERVE=false
  expect_error pipe_no_wb_pin "write-back entry that has gone" mapc_pipe.m RULE_WB_PIN=false
}

echo "model: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
