#!/usr/bin/env bash
# Synthesize the whole design coarsely and count storage and multipliers
set -u
cd "$(dirname "$0")/.."
mkdir -p build/synth
log=build/synth/synth.log

# Keep memories and multipliers as cells so they can be counted
echo "synth: reading and elaborating rfl_top"
if ! TMPDIR=/tmp yosys -q -l "$log" -s syn/synth.ys > /dev/null 2>&1; then
  tail -20 "$log"
  echo "synth: FAILED (see $log)"
  exit 1
fi
python3 scripts/synth_report.py build/synth/rfl_top.json
