#!/usr/bin/env bash
# Place and route one unit in the OpenROAD flow
set -u
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD:-build}
unit=${UNIT:-}
module=${UNIT_MODULE:-}
stage=${PNR_STAGE:-finish}
jobs=${NUM_CORES:-2}

fail() {
  echo "pnr: FAILED: $1"
  exit 1
}

[[ -n "$unit" ]] || fail "name a unit, for example make pnr UNIT=chest"
[[ -n "${FLOW_HOME:-}" && -f "$FLOW_HOME/Makefile" ]] || fail "FLOW_HOME does not point to the OpenROAD flow"

# Sub-modules get a work folder of their own
name=${module:-$unit}
work=$root/$build/pnr/$name
flow=(make -C "$work" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$work" NUM_CORES="$jobs" UNIT="$unit")
if [[ -n "$module" ]]; then
  [[ -n "${UNIT_FILES:-}" ]] || fail "give the file list of $module in UNIT_FILES"
  flow+=(UNIT_MODULE="$module" UNIT_FILES="$UNIT_FILES" UNIT_PARAMS="${UNIT_PARAMS:-}")
fi
mkdir -p "$work"

# Synthesize, then find the outputs with logic after their flip-flop
echo "pnr: $name up to $stage in $build/pnr/$name, log in $build/pnr/$name/flow.log"
start=$(date +%s)
TMPDIR=/tmp "${flow[@]}" synth >> "$work/flow.log" 2>&1 || fail "flow synthesis (see $work/flow.log)"
libs=$("${flow[@]}" -s print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: *//p')
design=$("${flow[@]}" -s print-DESIGN_NAME 2>/dev/null | sed -n 's/^DESIGN_NAME: *//p')
[[ -n "$libs" && -n "$design" ]] || fail "cannot read the flow's library list and design name"
RFL_LIBS="$libs" RFL_DESIGN="$design" RFL_NETLIST="$work/results/asap7/$design/base/1_2_yosys.v" \
  RFL_SDC="$root/syn/constraint.sdc" RFL_OUTPUTS="$work/outputs.txt" \
  sta -no_init -no_splash -exit scripts/pnr_outputs.tcl > "$work/outputs.log" 2>&1 \
  || fail "output check (see $work/outputs.log)"

# Run the flow up to the stage asked for, continuing a stopped run
TMPDIR=/tmp "${flow[@]}" "$stage" >> "$work/flow.log" 2>&1
status=$?
echo "pnr: flow exit $status after $(( ($(date +%s) - start) / 60 )) min"
if [[ $status != 0 ]]; then
  grep -E "^\[ERROR|Error" "$work/flow.log" | tail -5
fi

# Report
python3 scripts/pnr_report.py "$work" || status=1
exit $status
