#!/usr/bin/env bash
# Run every unit test, the cross-checks and the top-level tests
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"
jobs=${JOBS:-$(nproc)}
units="control ingress symbol_timing fft buffers seqgen chest pdcch equalizer pss_search ssb_detect tracking"
pass=0
fail=0
known=0

# Top-level build on every core, then its lines, which hold most of the
# simulation time, so they start first and run at full priority
echo "test: top-level build and tests started in the background"
RUN_JOBS=${RUN_JOBS:-$jobs} VL_BUILD_JOBS=$jobs make --no-print-directory BUILD=$build test-top > "$build/test_top.log" 2>&1 &
top_pid=$!

# Cross-checks outside the simulator, beside the tests at a lower priority
run_check() {
  local name=$1; shift
  nice -n 5 "$@" > "$build/check_$name.log" 2>&1
  echo $? > "$build/check_$name.rc"
}
rm -f "$build"/check_*.rc
run_check reg_header python3 scripts/check_reg_header.py &
check_pids=$!
run_check model_py3gpp scripts/check_model.sh &
check_pids="$check_pids $!"

# Unit builds and tests at a lower priority, two runs per unit at a time
echo "test: unit tests ($units)"
printf '%s\n' $units | nice -n 5 xargs -P "$jobs" -I{} sh -c \
  "RUN_JOBS=2 VL_BUILD_JOBS=2 make --no-print-directory BUILD=$build test-{} > $build/test_{}.log 2>&1; echo \$? > $build/test_{}.rc"
for u in $units; do
  rc=$(cat "$build/test_$u.rc" 2>/dev/null || echo 1)
  if [[ -f $build/unit_$u/summary ]]; then
    read -r p f k < "$build/unit_$u/summary"
  else
    p=0; f=1; k=0
  fi
  if [[ $rc != 0 && $f == 0 ]]; then
    f=1
  fi
  pass=$((pass + p)); fail=$((fail + f)); known=$((known + k))
  echo "test: unit $u: $p passed, $f failed, $k known"
  [[ $f != 0 ]] && tail -30 "$build/test_$u.log" | sed 's/^/      /'
done

# Cross-checks, the sequence generator's on its unit's test output
run_check seqgen_py3gpp python3 dv/py/check_seqgen_py3gpp.py "$build/unit_seqgen"
wait $check_pids
for name in reg_header seqgen_py3gpp model_py3gpp; do
  if [[ $(cat "$build/check_$name.rc" 2>/dev/null) == 0 ]]; then
    pass=$((pass + 1)); echo "test: check $name passed"
  else
    fail=$((fail + 1)); echo "test: check $name FAILED"; tail -20 "$build/check_$name.log" | sed 's/^/      /'
  fi
done

# Top-level tests
echo "test: waiting for the top-level tests"
wait $top_pid || true
if [[ -f $build/top/summary ]]; then
  read -r p f k < $build/top/summary
else
  p=0; f=1; k=0
  tail -30 $build/test_top.log | sed 's/^/      /'
fi
grep -E "^(PASS|FAIL|KNOWN) " $build/test_top.log | sed 's/^/      /'
pass=$((pass + p)); fail=$((fail + f)); known=$((known + k))
echo "test: top: $p passed, $f failed, $k known"

# Target figures summed over the parallel top-level runs; a missed target
# (exit 3) counts as known only when the script prints the figure text of
# its entry in dv/tb/known_issues.txt
run_figure() {
  local name=$1; shift
  local rc=0 listed
  "$@" > "$build/figure_$name.log" 2>&1 || rc=$?
  grep -E "^(miss|problem|cellsearch_figure|sinr_target):" "$build/figure_$name.log" | sed 's/^/      /'
  listed=$(awk -v key="figure_$name" '/^[^ \t#]/ { inside = ($1 == key); next }
    inside && $1 == "figure" { sub(/^[ \t]*figure[ \t]+/, ""); print; exit }' dv/tb/known_issues.txt)
  if [[ $rc == 0 ]]; then
    pass=$((pass + 1)); echo "test: figure $name met"
  elif [[ $rc == 3 && -n $listed ]] && grep -qF -- "$listed" "$build/figure_$name.log"; then
    known=$((known + 1)); echo "test: figure $name missed as listed ($listed)"
  else
    fail=$((fail + 1)); echo "test: figure $name FAILED"
  fi
}
run_figure cellsearch python3 dv/py/cellsearch_figure.py "$build/top"
run_figure sinr python3 scripts/sinr_target.py "$build/top"

# Totals, also kept for the closing line of CI
echo "$pass $fail $known" > "$build/test_summary"
echo "test: $((pass + fail + known)) tests, $pass passed, $fail failed, $known known"
[[ $fail == 0 ]]
