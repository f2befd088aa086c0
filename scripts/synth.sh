#!/usr/bin/env bash
# Synthesize the whole design coarsely and count storage and multipliers
set -u
cd "$(dirname "$0")/.."
mkdir -p build/synth
log=build/synth/synth.log

# Keep memories and multipliers as cells so they can be counted
echo "synth: reading and elaborating rfl_top"
if ! TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang -Irtl/include -f rtl/rfl_top.f --top rfl_top
  hierarchy -check -top rfl_top
  proc
  flatten
  opt -full
  wreduce
  memory -nomap
  opt_clean
  stat
  write_json build/synth/rfl_top.json
" > /dev/null 2>&1; then
  tail -20 "$log"
  echo "synth: FAILED (see $log)"
  exit 1
fi
python3 scripts/synth_report.py build/synth/rfl_top.json
