#!/usr/bin/env bash
# Run every formal proof

set -uo pipefail

root="$(cd "$(dirname "${BASH_SOURCE[0]}")/../.." && pwd)"
proofs="$root/dv/formal"
work="$root/build/formal"
limit="${FORMAL_TIMEOUT:-1800}"

if ! command -v sby > /dev/null; then
  echo "sby not found"
  echo "0 passed, 1 failed"
  exit 1
fi

mkdir -p "$work"
passed=0
failed=0

# Run each proof from its own folder, because sby resolves [files] from the working directory
cd "$proofs"
for sby_file in *.sby; do
  name="${sby_file%.sby}"
  echo "running $name"
  start=$(date +%s)
  timeout "$limit" sby -f -d "$work/$name" "$sby_file" > "$work/$name.log" 2>&1
  code=$?
  seconds=$(( $(date +%s) - start ))

  # Take the verdict from the status file, so that an undecided or crashed run is a failure
  verdict="ERROR"
  if [ "$code" -eq 124 ]; then
    verdict="TIMEOUT"
  elif [ -f "$work/$name/status" ]; then
    verdict="$(awk '{print $1; exit}' "$work/$name/status")"
  fi

  if [ "$code" -eq 0 ] && [ "$verdict" = "PASS" ]; then
    passed=$((passed + 1))
    printf '%-20s PASS     %5d s\n' "$name" "$seconds"
  else
    failed=$((failed + 1))
    printf '%-20s %-8s %5d s  log build/formal/%s.log\n' "$name" "$verdict" "$seconds" "$name"
  fi
done

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
