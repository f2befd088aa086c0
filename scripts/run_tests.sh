#!/usr/bin/env bash
# Run every line of a test list against one simulator binary
#
# A list line is "name plusargs..."; lines starting with # are skipped. A
# line whose name ends in ":known" is a listed known issue, and its entry in
# the known-issue list (KNOWN_ISSUES, default dv/tb/known_issues.txt) states
# the failure it expects. It is reported KNOWN only when its run fails in
# exactly that way, and FAIL otherwise. A unit list's lines are looked up
# under "unit/name" (KNOWN_PREFIX, default the unit's folder name). Each run
# gets +OUTDIR with the folder for any files it writes. Runs go in parallel
# (RUN_JOBS, default the core count); STOP_ON_FAIL=1 runs them one by one
# and stops at the first failure. A run that exceeds RUN_TIMEOUT seconds of
# wall time (default 900) fails as timed out. With COVERAGE_DIR set, each
# run writes its coverage database there under the run's name. Each run gets
# a Verilator seed (+verilator+seed) for its random initial state, the CRC of
# its known-issue name plus VL_SEED_OFFSET (default 0), and its log begins
# with the command that repeats it.
set -u
bin=$1
list=$2
out=$3
mkdir -p "$out"
jobs=${RUN_JOBS:-$(nproc)}
export RUN_TIMEOUT=${RUN_TIMEOUT:-900}
[[ ${STOP_ON_FAIL:-0} == 1 ]] && jobs=1
root=$(cd "$(dirname "$0")/.." && pwd)
export KNOWN_ISSUES=${KNOWN_ISSUES:-$root/dv/tb/known_issues.txt}

# Name unit lines by their unit
if [[ -z ${KNOWN_PREFIX+set} ]]; then
  KNOWN_PREFIX=""
  list_dir=$(cd "$(dirname "$list")" && pwd)
  if [[ $(basename "$(dirname "$list_dir")") == unit ]]; then
    KNOWN_PREFIX="$(basename "$list_dir")/"
  fi
fi
export KNOWN_PREFIX
export VL_SEED_OFFSET=${VL_SEED_OFFSET:-0}

# Derive the Verilator seed of a line, never 0, which would pick one at random
vl_seed() {
  local crc
  read -r crc _ < <(printf '%s' "$1" | cksum)
  echo $(( (crc + VL_SEED_OFFSET) % 2147483646 + 1 ))
}
export -f vl_seed

# Compare a failed run with its entry; print known, timeout or fail and why
known_verdict() {
  local log=$1 rc=$2 key=$3 expects
  if [[ ! -f $KNOWN_ISSUES ]]; then
    echo "fail no known-issue list $KNOWN_ISSUES"
    return
  fi
  expects=$(awk -v key="$key" '
    /^[^ \t#]/ { inside = ($1 == key); next }
    inside && $1 == "expect" { sub(/^[ \t]*expect[ \t]+/, ""); print }' "$KNOWN_ISSUES")
  if [[ -z $expects ]]; then
    echo "fail no entry with an expect line for $key in the known-issue list"
    return
  fi
  if (( rc == 124 )); then
    echo "timeout"
    return
  fi
  if (( rc == 0 || rc >= 128 )); then
    echo "fail exit status $rc, not a failed test"
    return
  fi
  awk -v expects="$expects" '
    BEGIN {
      n = split(expects, line, "\n")
      for (i = 1; i <= n; i++) {
        if (!match(line[i], /^[0-9]+[ \t]+/)) { bad = "unparsed expect line: " line[i]; exit }
        want[i] = substr(line[i], 1, RLENGTH) + 0
        text[i] = substr(line[i], RLENGTH + 1)
        total += want[i]
      }
    }
    /^(\[[0-9]+\] )?ERROR/ {
      errors++
      for (i = 1; i <= n; i++) if (index($0, text[i])) { seen[i]++; next }
      if (unmatched == "") unmatched = $0
      next
    }
    /TEST FAILED/ && match($0, /: [0-9]+ errors/) {
      summaries++
      count = substr($0, RSTART + 2, RLENGTH - 9) + 0
    }
    /%Fatal/ {
      if ($0 ~ /TEST FAILED/ || $0 ~ /: test [^ ]+ failed$/) {
        match($0, /%Fatal: [^ ]+:[0-9]+:/)
        stop = substr($0, RSTART + 8, RLENGTH - 8)
        next
      }
    }
    /%Error: .*: Verilog [$]stop$/ && stop != "" && index($0, stop) { next }
    /%Error|%Fatal/ { if (other == "") other = $0 }
    END {
      if (bad != "") { print "fail " bad; exit }
      if (other != "") { print "fail " other; exit }
      if (summaries != 1) { print "fail no TEST FAILED summary with an error count"; exit }
      if (count != total || errors != total) {
        printf "fail %d errors in the summary and %d ERROR lines, %d expected\n", count, errors, total
        exit
      }
      if (unmatched != "") { print "fail unexpected " unmatched; exit }
      for (i = 1; i <= n; i++) if (seen[i] + 0 != want[i]) {
        printf "fail %d ERROR lines with \"%s\", %d expected\n", seen[i], text[i], want[i]
        exit
      }
      print "known"
    }' "$log"
}
export -f known_verdict

run_one() {
  local bin=$1 out=$2 line=$3
  local name args known=0
  read -r name args <<< "$line"
  if [[ "$name" == *:known ]]; then
    known=1
    name=${name%:known}
  fi
  local log="$out/$name.log" start result rc verdict="" seed
  start=$(date +%s)
  seed=$(vl_seed "$KNOWN_PREFIX$name")
  if [[ -n ${COVERAGE_DIR:-} ]]; then
    args="$args +verilator+coverage+file+$COVERAGE_DIR/$name.dat"
  fi

  # Log the command first, so that a failed run can be repeated by hand
  echo "run: $bin +verilator+rand+reset+2 +verilator+seed+$seed +OUTDIR=$out $args" > "$log"
  # shellcheck disable=SC2086
  timeout "$RUN_TIMEOUT" "$bin" +verilator+rand+reset+2 +verilator+seed+"$seed" +OUTDIR="$out" $args >> "$log" 2>&1
  rc=$?
  if [[ $rc == 0 ]] && grep -q "^TEST PASSED" "$log"; then
    result=pass
  elif [[ $known == 1 ]]; then
    verdict=$(known_verdict "$log" "$rc" "$KNOWN_PREFIX$name")
    result=${verdict%% *}
    verdict=${verdict#"$result"}
  elif [[ $rc == 124 ]]; then
    result=timeout
  else
    result=fail
  fi
  echo "$result $known $(( $(date +%s) - start ))$verdict" > "$out/$name.result"
}
export -f run_one

# Collect the runs
mapfile -t lines < <(grep -v '^\s*#' "$list" | grep -v '^\s*$')
rm -f "$out"/*.result
if [[ $jobs == 1 ]]; then
  for line in "${lines[@]}"; do
    run_one "$bin" "$out" "$line"
    name=${line%% *}; name=${name%:known}
    read -r result _ < "$out/$name.result"
    if [[ ${STOP_ON_FAIL:-0} == 1 && $result != pass && $result != known ]]; then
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
  read -r result known secs why < "$out/$name.result"
  if [[ $result == pass ]]; then
    pass=$((pass + 1))
    if [[ $known == 1 ]]; then
      echo "PASS  $name (${secs}s, listed known issue that now passes: clear its flag and entry)"
    else
      echo "PASS  $name (${secs}s)"
    fi
  elif [[ $result == known ]]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $name (${secs}s, fails as its known-issue entry expects)"
  elif [[ $result == timeout ]]; then
    fail=$((fail + 1))
    echo "FAIL  $name (timed out after ${secs}s), log $out/$name.log"
  else
    fail=$((fail + 1))
    if [[ $known == 1 ]]; then
      echo "FAIL  $name (${secs}s, listed known issue, not as its entry expects: $why), log $out/$name.log"
    else
      echo "FAIL  $name (${secs}s), log $out/$name.log"
    fi
    tail -15 "$out/$name.log" | sed 's/^/      /'
  fi
done
echo "$pass passed, $fail failed, $known_fail known"
echo "$pass $fail $known_fail" > "$out/summary"
[[ $fail == 0 ]]
