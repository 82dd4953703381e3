#!/usr/bin/env bash
# Run every formal proof

set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
proofs="$root/dv/formal"
work="$root/build/formal"
limit="${FORMAL_TIMEOUT:-1800}"
jobs="${FORMAL_JOBS:-$(nproc)}"

if ! command -v sby > /dev/null; then
  echo "sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$work"

# Run one proof from its own folder, because sby resolves [files] from the
# working directory, and leave its verdict in a file
run_proof() {
  local sby_file=$1
  local name="${sby_file%.sby}"
  local start code seconds verdict
  start=$(date +%s)
  echo "running $name"
  (cd "$proofs" && timeout "$limit" sby -f -d "$work/$name" "$sby_file" > "$work/$name.log" 2>&1)
  code=$?
  seconds=$(($(date +%s) - start))

  # Take the verdict from the status file, so that an undecided or crashed run is a failure
  verdict="ERROR"
  if [ "$code" -eq 124 ]; then
    verdict="STOPPED"
  elif [ -f "$work/$name/status" ]; then
    verdict="$(awk '{print $1; exit}' "$work/$name/status")"
  fi
  if [ "$code" -ne 0 ] && [ "$verdict" = "PASS" ]; then
    verdict="ERROR"
  fi

  # Fail a proof whose script selects nothing, such as a cut that no longer names a wire
  if [ "$verdict" = "PASS" ] && grep -q "did not match any" "$work/$name/model/design.log" 2> /dev/null; then
    verdict="EMPTYSEL"
  fi
  printf '%s %s %s\n' "$name" "$verdict" "$seconds" > "$work/$name.verdict"
  printf '%-20s %-8s %5d s\n' "$name" "$verdict" "$seconds"
}
export -f run_proof
export proofs work limit

# Run the proofs side by side
cd "$proofs"
sby_files=(*.sby)
rm -f "$work"/*.verdict
printf '%s\n' "${sby_files[@]}" | xargs -P "$jobs" -I{} bash -c 'run_proof "$1"' _ {}

# Count the verdicts, a missing one being a failure
passed=0
failed=0
for sby_file in "${sby_files[@]}"; do
  name="${sby_file%.sby}"
  verdict="$(awk '{print $2}' "$work/$name.verdict" 2> /dev/null)"
  if [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
  else
    failed=$((failed + 1))
    if [ "$verdict" = "STOPPED" ]; then
      verdict="stopped by the wall-clock limit of $limit s"
    fi
    echo "$name: ${verdict:-no verdict}, log build/formal/$name.log"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
