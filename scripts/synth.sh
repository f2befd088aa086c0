#!/usr/bin/env bash
# Synthesize the design: storage, multipliers, macros and timing before placement
set -u
cd "$(dirname "$0")/.."
root=$PWD
build=${BUILD:-build}
out=$root/$build/synth
mkdir -p "$out"
start=$(date +%s)
jobs=${VL_BUILD_JOBS:-2}
times=()

fail() {
  echo "synth: FAILED: $1"
  exit 1
}

elapsed() {
  local seconds=$(( $(date +%s) - $1 ))
  printf '%dm%02ds' $((seconds / 60)) $((seconds % 60))
}

[[ -n "${FLOW_HOME:-}" && -f "$FLOW_HOME/Makefile" ]] || fail "FLOW_HOME does not point to the OpenROAD flow"
for tool in yosys verilator sta make python3; do
  command -v "$tool" > /dev/null || fail "$tool not found"
done

# Check the RAM wrappers, first as simulated and then on the macro models
step=$(date +%s)
for branch in array macros; do
  echo "synth: RAM wrapper test, $branch branch"
  defines=()
  models=()
  if [[ $branch == macros ]]; then
    defines=(+define+RFL_ASAP7_MACROS)
    models=(-f dv/unit/common/macros.f)
  fi
  dir=$out/ram_$branch
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert --x-assign unique --x-initial unique \
    -Wno-lint -Wno-style -Wno-fatal "${defines[@]}" --top-module tb_ram \
    -f dv/unit/common/tb.f "${models[@]}" -Mdir "$dir" -o Vtb --build-jobs "$jobs" \
    > "$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    fail "RAM wrapper test does not build ($dir/build.log)"
  fi
  "$dir/Vtb" +verilator+rand+reset+2 +SEED=1 > "$dir/run.log" 2>&1
  grep -q "^TEST PASSED" "$dir/run.log" || { tail -20 "$dir/run.log"; fail "RAM wrapper test ($dir/run.log)"; }
  grep "^TEST PASSED" "$dir/run.log"
done

# Lint the macro branch at the design's array shapes, which make lint does not see
echo "synth: lint of the macro branch"
for shape in "sp 1272 24 11" "sp 512 24 9" "sp 768 12 10" "1r1w 768 40 10" "1r1w 106 64 7" \
  "1r1w 256 20 8" "1r1w 144 32 8"; do
  read -r kind depth width aw <<< "$shape"
  wrapper=rfl_ram_$kind
  log=$out/lint_${kind}_${depth}x${width}.log
  verilator --lint-only -Wall -Wno-UNUSEDPARAM +define+RFL_ASAP7_MACROS --top-module "$wrapper" \
    -GDEPTH="$depth" -GWIDTH="$width" -GAW="$aw" rtl/common/$wrapper.v syn/rtl/${wrapper}_macros.v \
    syn/macros/*.v > "$log" 2>&1 || { cat "$log"; fail "Verilator lint of $wrapper at $depth x $width"; }
  slang -DRFL_ASAP7_MACROS --top "$wrapper" -GDEPTH="$depth" -GWIDTH="$width" -GAW="$aw" -Wextra \
    rtl/common/$wrapper.v syn/rtl/${wrapper}_macros.v syn/macros/*.v > "$log" 2>&1 \
    && ! grep -q "warning:" "$log" || { cat "$log"; fail "slang lint of $wrapper at $depth x $width"; }
done
times+=("wrapper test and lint $(elapsed "$step")")

# Coarse synthesis keeps memories and multipliers as cells so they can be counted
step=$(date +%s)
echo "synth: coarse synthesis of rfl_top"
if ! TMPDIR=/tmp yosys -q -l "$out/coarse.log" -s syn/synth.ys \
  -p "write_json $out/coarse.json" > /dev/null 2>&1; then
  tail -20 "$out/coarse.log"
  fail "coarse synthesis (see $out/coarse.log)"
fi
times+=("coarse synthesis $(elapsed "$step")")

# Synthesize for ASAP7 in the OpenROAD flow, from a clean work folder
step=$(date +%s)
echo "synth: OpenROAD flow synthesis for ASAP7, log in $out/flow.log"
rm -rf "$out/flow"
mkdir -p "$out/flow"
flow=(make -C "$out/flow" -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  WORK_HOME="$out/flow" NUM_CORES="$jobs")
if ! "${flow[@]}" synth > "$out/flow.log" 2>&1; then
  grep -iE "error" "$out/flow.log" | head -20
  tail -20 "$out/flow.log"
  fail "flow synthesis (see $out/flow.log)"
fi
results=$out/flow/results/asap7/rfl_top/base
reports=$out/flow/reports/asap7/rfl_top/base
for file in "$results/1_2_yosys.v" "$results/1_synth.odb" "$results/mem.json" "$reports/synth_stat.txt"; do
  [[ -s "$file" ]] || fail "the flow left no $file"
done
times+=("flow synthesis $(elapsed "$step")")

# Time the netlist at the slow corner with the flow's own library list
step=$(date +%s)
echo "synth: timing before placement"
libs=$("${flow[@]}" -s print-LIB_FILES 2>/dev/null | sed -n 's/^LIB_FILES: *//p')
[[ -n "$libs" ]] || fail "cannot read the flow's library list"
if ! RFL_LIBS="$libs" RFL_NETLIST="$results/1_2_yosys.v" RFL_SDC="$root/syn/constraint.sdc" \
  RFL_TIMING_OUT="$out/timing.txt" RFL_WORST_PATH="$out/worst_path.txt" \
  sta -no_init -no_splash -exit scripts/synth_timing.tcl > "$out/timing.log" 2>&1; then
  tail -20 "$out/timing.log"
  fail "timing (see $out/timing.log)"
fi
times+=("timing $(elapsed "$step")")
times+=("total $(elapsed "$start")")

# Report
python3 scripts/synth_report.py --coarse "$out/coarse.json" --flow-mem "$results/mem.json" \
  --stat "$reports/synth_stat.txt" --netlist "$results/1_2_yosys.v" --timing "$out/timing.txt" \
  --times "$(IFS=,; echo "${times[*]}" | sed 's/,/, /g')" --out "$out/report.txt"
status=$?
echo "synth: report in $build/synth/report.txt, worst path in $build/synth/worst_path.txt"
exit $status
