#!/usr/bin/env bash
# Protocol model runs
set -u

here=$(cd "$(dirname "$0")" && pwd)
build=${MODEL_BUILD_DIR:-$here/../../build/model}
limit=300
failures=0
mkdir -p "$build"

if ! command -v rumur >/dev/null || ! command -v cc >/dev/null; then
  echo "FAIL rumur or cc not found"
  exit 1
fi

# Run one model with constant overrides. The expectation is "pass" or an
# extended regular expression that the counterexample must match.
check() {
  local name=$1 model=$2 flags=$3 expect=$4
  shift 4
  local source=$build/$name.m log=$build/$name.log

  # Apply overrides
  cp "$here/$model.m" "$source"
  for setting in "$@"; do
    local constant=${setting%%=*} value=${setting#*=}
    sed -i "s/^  $constant: [a-z0-9]*;/  $constant: $value;/" "$source"
    if ! grep -q "^  $constant: $value;" "$source"; then
      echo "FAIL $name: no constant $constant"
      failures=$((failures + 1))
      return
    fi
  done

  # Generate and compile the verifier
  echo "run  $name ${*:-}"
  if ! rumur $flags "$source" --output "$build/$name.c" >"$log" 2>&1 ||
     ! cc -O2 -mcx16 -pthread -o "$build/$name" "$build/$name.c" >>"$log" 2>&1; then
    echo "FAIL $name: build, see $log"
    failures=$((failures + 1))
    return
  fi

  # Run under the time limit
  local start=$SECONDS status
  timeout $limit "$build/$name" >"$log" 2>&1
  status=$?
  local seconds=$((SECONDS - start))
  local states
  states=$(grep -Eo '[0-9]+ states' "$log" | tail -1)

  if [ $status -eq 124 ]; then
    echo "FAIL $name: over $limit s"
    failures=$((failures + 1))
  elif [ "$expect" = pass ]; then
    if [ $status -eq 0 ] && grep -q "No error found" "$log"; then
      echo "PASS $name: ${states:-? states}, $seconds s"
    else
      echo "FAIL $name: $(grep -A2 -E 'error trace for|violated' "$log" | grep -v '^$' | head -2 | tr -s '\t\n' '  ')"
      failures=$((failures + 1))
    fi
  elif [ $status -ne 0 ] && grep -Eq "$expect" "$log"; then
    echo "PASS $name: counterexample found, ${states:-? states}, $seconds s"
  else
    echo "FAIL $name: expected counterexample not found"
    failures=$((failures + 1))
  fi
}

commands="--deadlock-detection off"
pipeline=""

# Protocol as implemented
check commands cay_update_commands "$commands" pass
check pipeline cay_update_pipeline "$pipeline" pass

# Each rule removed in turn must give its counterexample
check commands_no_flush cay_update_commands "$commands" \
  "stale or half-staged" FlushOnClear=false
check commands_no_halt cay_update_commands "$commands" \
  "stale or half-staged|behind a lost" HaltOnError=false
check commands_flip_during_slot cay_update_commands "$commands" \
  "behind a lost|current epoch" FlipWaitsSlot=false
check commands_held_flip cay_update_commands "$commands" \
  "second FLIP" EngineHoldsCommand=true HostMayClearEarly=false \
  HostReadsEpochWhenIdle=false
check commands_held_write cay_update_commands "$commands" \
  "stale or zeroed|stale or half-staged" EngineHoldsCommand=true
check commands_read_early cay_update_commands "$commands" \
  "read-back data" HostWaitsReadValid=false
check commands_read_valid_kept cay_update_commands "$commands" \
  "another READ" ReadValidClearOnDrop=false
check commands_read_wait_blind cay_update_commands "$commands" \
  "update always completes" HostWatchesErrorWhileReading=false
check commands_read_valid_any cay_update_commands "$commands" \
  "another READ" ReadValidOnLastRead=false
check pipeline_slot_unplanned cay_update_pipeline "$pipeline" \
  "collide" SlotPlannedAhead=false
check pipeline_queue_credits cay_update_pipeline "$pipeline" \
  "run short|overflows" CreditsCountPipeline=false
check pipeline_flip_during_slot cay_update_pipeline "$pipeline" \
  "table copy" FlipWaitsSlot=false
check pipeline_retire_early cay_update_pipeline "$pipeline" \
  "table copy" FlipWaitsDrain=false
check pipeline_bus_short cay_update_pipeline "$pipeline" \
  "before its marker" HoldCycles=4

# Route update protocol as specified, then with one rule broken in turn.
# The broken runs search on one thread so that the trace is the shortest.
route="--threads 2"
route_trace="--threads 1"
check route cay_route_update "$route" pass
check route_two_vrfs cay_route_update "$route" pass \
  Vrfs=2 FirstScenario=4 LastScenario=4
check route_rl1_shared_child cay_route_update "$route_trace" \
  "neither the old nor the new" Vrfs=2 FirstScenario=4 LastScenario=4 \
  OwnDefaultChild=false
check route_slot_back_to_back cay_route_update "$route_trace" \
  "reloaded before its marker" OneSlotInFlight=false
check route_link_before_child cay_route_update "$route_trace" \
  "neither the old nor the new" ChildBeforeLink=false
check route_slot_marker_target cay_route_update "$route_trace" \
  "host sequence completes" MarkerAfterLoad=false

if [ $failures -ne 0 ]; then
  echo "model: $failures failed"
  exit 1
fi
echo "model: all passed"
