#!/usr/bin/env bash
# Run every line of a test list against one simulator binary
#
# A list line is "name plusargs..."; lines starting with # are skipped.
# A line whose name ends in ":known" is a listed known issue: it runs, its
# result is reported, and a failure does not fail the run. Each run gets
# +OUTDIR with the folder for any files it writes. Runs go in
# parallel (RUN_JOBS, default the core count); STOP_ON_FAIL=1 runs them one
# by one and stops at the first failure. A run that exceeds RUN_TIMEOUT
# seconds of wall time (default 900) fails as timed out. With COVERAGE_DIR
# set, each run writes its coverage database there under the run's name.
set -u
bin=$1
list=$2
out=$3
mkdir -p "$out"
jobs=${RUN_JOBS:-$(nproc)}
export RUN_TIMEOUT=${RUN_TIMEOUT:-900}
[[ ${STOP_ON_FAIL:-0} == 1 ]] && jobs=1

run_one() {
  local bin=$1 out=$2 line=$3
  local name args known=0
  read -r name args <<< "$line"
  if [[ "$name" == *:known ]]; then
    known=1
    name=${name%:known}
  fi
  local log="$out/$name.log" start result rc
  start=$(date +%s)
  if [[ -n ${COVERAGE_DIR:-} ]]; then
    args="$args +verilator+coverage+file+$COVERAGE_DIR/$name.dat"
  fi
  # shellcheck disable=SC2086
  timeout "$RUN_TIMEOUT" "$bin" +verilator+rand+reset+2 +OUTDIR="$out" $args > "$log" 2>&1
  rc=$?
  if [[ $rc == 0 ]] && grep -q "^TEST PASSED" "$log"; then
    result=pass
  elif [[ $rc == 124 ]]; then
    result=timeout
  else
    result=fail
  fi
  echo "$result $known $(( $(date +%s) - start ))" > "$out/$name.result"
}
export -f run_one

# Collect the runs
mapfile -t lines < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
rm -f "$out"/*.result
if [[ $jobs == 1 ]]; then
  for line in "${lines[@]}"; do
    run_one "$bin" "$out" "$line"
    name=${line%% *}; name=${name%:known}
    read -r result known _ < "$out/$name.result"
    if [[ ${STOP_ON_FAIL:-0} == 1 && $result == fail && $known == 0 ]]; then
      break
    fi
  done
else
  printf '%s\n' "${lines[@]}" | xargs -P "$jobs" -I{} bash -c 'run_one "$0" "$1" "$2"' "$bin" "$out" {}
fi

# Report in list order
pass=0
fail=0
known_fail=0
for line in "${lines[@]}"; do
  name=${line%% *}
  name=${name%:known}
  if [[ ! -f "$out/$name.result" ]]; then
    fail=$((fail + 1))
    echo "FAIL  $name (no result, the run did not finish)"
    continue
  fi
  read -r result known secs < "$out/$name.result"
  if [[ $result == pass ]]; then
    pass=$((pass + 1))
    echo "PASS  $name (${secs}s)"
  elif [[ $known == 1 ]]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $name (${secs}s, listed known issue)"
  elif [[ $result == timeout ]]; then
    fail=$((fail + 1))
    echo "FAIL  $name (timed out after ${secs}s), log $out/$name.log"
  else
    fail=$((fail + 1))
    echo "FAIL  $name (${secs}s), log $out/$name.log"
    tail -15 "$out/$name.log" | sed 's/^/      /'
  fi
done
echo "$pass passed, $fail failed, $known_fail known"
echo "$pass $fail $known_fail" > "$out/summary"
[[ $fail == 0 ]]
