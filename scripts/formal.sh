#!/usr/bin/env bash
# Run every SymbiYosys proof of dv/formal; an undecided or failed proof fails
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}/formal
# Limit each process's CPU time, and the wall time loosely, because a loaded
# machine stretches the wall time of a proof several times
cpu_limit=${FORMAL_CPU_LIMIT:-1800}
wall_limit=${FORMAL_TIMEOUT:-7200}
mkdir -p "$build"

if ! command -v sby > /dev/null; then
  echo "formal: FAILED, sby not found"
  exit 1
fi

# Run the proofs one after another and keep each log
failed=0
for proof in dv/formal/*.sby; do
  name=$(basename "$proof" .sby)
  log=$build/$name.log
  echo "formal: $name started"
  start=$(date +%s)
  (ulimit -t "$cpu_limit" && timeout "$wall_limit" sby -f --prefix "$build/$name" "$proof") > "$log" 2>&1
  rc=$?
  grep -E "DONE \(" "$log" | sed -E "s/^SBY +[0-9:]+ +/formal:   /"
  if [[ $rc != 0 ]]; then
    [[ $rc == 124 ]] && echo "formal:   timed out after $wall_limit s"
    grep -E "summary: +failed|Assert failed" "$log" | head -5 | sed -E "s/^SBY +[0-9:]+ +/formal:   /"
    echo "formal: $name FAILED after $(( $(date +%s) - start )) s (log $log)"
    failed=1
  else
    echo "formal: $name passed after $(( $(date +%s) - start )) s"
  fi
done

if [[ $failed != 0 ]]; then
  echo "formal: FAILED"
  exit 1
fi
echo "formal: every proof passed"
