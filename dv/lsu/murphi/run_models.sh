#!/usr/bin/env bash
# =============================================================================
# run_models.sh
# Model checks of the LSU ordering protocol
# =============================================================================
# Usage: run_models.sh BUILD_DIR

set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${1:?usage: run_models.sh BUILD_DIR}
threads=2
time_limit=600

for tool in rumur cc sed timeout; do
  command -v "$tool" >/dev/null || { echo "missing $tool"; exit 1; }
done
mkdir -p "$build" || exit 1

passed=0
failed=0

# -----------------------------------------------------------------------------
# Generate, compile and run one verifier
# -----------------------------------------------------------------------------
# Returns 2 when the verifier cannot be built, else the verifier's own status.
# Rumur is never given a depth bound, so a run that ends is a full search.
run_verifier() {
  local name=$1 source=$2
  local log=$build/$name.log
  rm -f "$build/$name" "$build/$name.c" "$log"
  rumur --threads "$threads" --pack-state off --output "$build/$name.c" "$source" >"$build/$name.gen.log" 2>&1 \
    || { cat "$build/$name.gen.log"; return 2; }
  cc -std=gnu11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1 \
    || { cat "$build/$name.cc.log"; return 2; }
  local start=$SECONDS
  timeout "$time_limit" "$build/$name" >"$log" 2>&1
  local status=$?
  elapsed=$((SECONDS - start))
  explored=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$log" | tail -n 1)
  return $status
}

first_error() {
  grep -A 2 'error trace for the error' "$1" | sed -n '3p' | sed 's/^[[:space:]]*//'
}

# -----------------------------------------------------------------------------
# Committed models: no error, no deadlock, every state explored
# -----------------------------------------------------------------------------
check_model() {
  local name=$1
  run_verifier "$name" "$here/$name.m"
  local status=$?
  if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "PASS  $name: $explored in ${elapsed}s"
    passed=$((passed + 1))
  elif [ $status -eq 2 ]; then
    echo "FAIL  $name: verifier did not build"
    failed=$((failed + 1))
  elif [ $status -eq 124 ]; then
    echo "FAIL  $name: no result within ${time_limit}s"
    failed=$((failed + 1))
  else
    echo "FAIL  $name: $(first_error "$build/$name.log") (see $build/$name.log)"
    failed=$((failed + 1))
  fi
}

check_model lsu_message
check_model lsu_cycle

# -----------------------------------------------------------------------------
# Planted faults: each scratch copy must end with the expected counterexample
# -----------------------------------------------------------------------------
# These are deliberate test faults, applied by sed to copies in the build
# folder to show that the models catch them. The committed models never carry
# them.
check_planted() {
  local name=$1 model=$2 edit=$3 expected=$4
  local copy=$build/$name.m
  sed "$edit" "$here/$model.m" >"$copy"
  if cmp -s "$copy" "$here/$model.m"; then
    echo "FAIL  $name: the edit no longer applies to $model.m"
    failed=$((failed + 1))
    return
  fi
  run_verifier "$name" "$copy"
  local status=$?
  if [ $status -eq 2 ]; then
    echo "FAIL  $name: planted copy did not build"
    failed=$((failed + 1))
  elif [ $status -ne 0 ] && grep -qF "$expected" "$build/$name.log"; then
    echo "PASS  $name: caught ($(first_error "$build/$name.log")) after $explored in ${elapsed}s"
    passed=$((passed + 1))
  else
    echo "FAIL  $name: expected \"$expected\" (see $build/$name.log)"
    failed=$((failed + 1))
  fi
}

message_raw='s/if slot < write_fill & write_queue\[slot\]\.line = line then/if false then/'
message_war='s/if read_table\[id\]\.valid & read_table\[id\]\.line = line then/if false then/'
cycle_raw='s/if s < now_write_fill & now_write_queue\[s\] = now_line_reg\.line then/if false then/'
cycle_war='s/if now_read_table\[id\]\.valid & now_read_table\[id\]\.line = now_line_reg\.line then/if false then/'
issued_ignored='s/return read_table\[id\]\.valid & read_table\[id\]\.issued;/return read_table[id].valid;/'

# Each path checks completion against the other path's registered state
completion_registered='s/complete\[t\] := assembly\[t\]\.state = TAG_OPEN & assembly\[t\]\.count = 0 & assembly\[t\]\.last_issued & assembly\[t\]\.shared_done;/complete[t] := assembly[t].state = TAG_OPEN \& ((r_hit[t] \& assembly[t].count = 0 \& assembly[t].last_issued \& now_assembly[t].shared_done) | (shared_hit[t] \& now_assembly[t].count = 0 \& now_assembly[t].last_issued) | (open_hit[t] \& assembly[t].count = 0 \& assembly[t].last_issued \& assembly[t].shared_done));/'

# Each path checks completion against the combined next state and pushes on its own
completion_per_path='s/ complete\[t\] := false;//'

stale='load returned a value other than the last store taken before it'
overlap='read and write to one line outstanding together'

check_planted planted_message_raw       lsu_message "$message_raw"           "$stale"
check_planted planted_message_war       lsu_message "$message_war"           "$stale"
check_planted planted_message_issued    lsu_message "$issued_ignored"        "stray R was taken as load data"
check_planted planted_cycle_raw         lsu_cycle   "$cycle_raw"             "$overlap"
check_planted planted_cycle_war         lsu_cycle   "$cycle_war"             "$overlap"
check_planted planted_cycle_issued      lsu_cycle   "$issued_ignored"        "stray R would be taken"
check_planted planted_cycle_registered  lsu_cycle   "$completion_registered" "complete load left out of the completion queue"
check_planted planted_cycle_per_path    lsu_cycle   "$completion_per_path"   "tag pushed twice"

echo "model checks: $passed passed, $failed failed"
[ "$failed" -eq 0 ]
