#!/usr/bin/env bash
# Elaborate the whole design in Yosys and check its netlist
set -u
cd "$(dirname "$0")/.."
mkdir -p build/elab
log=build/elab/elab.log

# Latches, loops, undriven and multiply driven nets all fail the run
if ! TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang -Irtl/include -f rtl/rfl_top.f --top rfl_top
  hierarchy -check -top rfl_top
  proc
  flatten
  opt_clean
  select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
  check -assert
" > /dev/null 2>&1; then
  grep -iE "error|warning|latch|loop|driver" "$log" | head -40
  echo "elab: FAILED (see $log)"
  exit 1
fi
if grep -qi "warning" "$log"; then
  grep -i "warning" "$log" | head -40
  echo "elab: FAILED, warnings in $log"
  exit 1
fi
echo "elab: clean (no latch, loop, undriven or multiply driven net)"
