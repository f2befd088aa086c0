#!/usr/bin/env bash
# Elaborate the whole design in Yosys and check its netlist
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build/elab"
log=$build/elab/elab.log

# Fail on latches, loops, undriven and multiply driven nets
if ! TMPDIR=/tmp yosys -q -l "$log" -s syn/elab.ys > /dev/null 2>&1; then
  grep -iE "error|warning|latch|loop|driver" "$log" | head -40
  echo "elab: FAILED (see $log)"
  exit 1
fi
if grep -qi "warning:" "$log"; then
  grep -i "warning:" "$log" | head -40
  echo "elab: FAILED, warnings in $log"
  exit 1
fi
echo "elab: clean (no latch, loop, undriven or multiply driven net)"
