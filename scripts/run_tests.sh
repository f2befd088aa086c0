#!/usr/bin/env bash
# Run every line of a test list against one simulator binary
#
# A list line is "name plusargs..."; lines starting with # are skipped.
# A line whose name ends in ":known" is a listed known issue: it runs, its
# result is reported, and a failure does not fail the run.
set -u
bin=$1
list=$2
out=$3
mkdir -p "$out"
pass=0
fail=0
known_fail=0
while read -r name args; do
  [[ -z "$name" || "$name" == \#* ]] && continue
  known=0
  if [[ "$name" == *:known ]]; then
    known=1
    name=${name%:known}
  fi
  log="$out/$name.log"
  start=$(date +%s)
  # shellcheck disable=SC2086
  if timeout 900 "$bin" +verilator+rand+reset+2 $args > "$log" 2>&1 && grep -q "^TEST PASSED" "$log"; then
    result=pass
  else
    result=fail
  fi
  secs=$(( $(date +%s) - start ))
  if [[ $result == pass ]]; then
    pass=$((pass + 1))
    echo "PASS  $name (${secs}s)"
  elif [[ $known == 1 ]]; then
    known_fail=$((known_fail + 1))
    echo "KNOWN $name (${secs}s, listed known issue)"
  else
    fail=$((fail + 1))
    echo "FAIL  $name (${secs}s), log $log"
    tail -15 "$log" | sed 's/^/      /'
    [[ ${STOP_ON_FAIL:-0} == 1 ]] && break
  fi
done < "$list"
echo "$pass passed, $fail failed, $known_fail known"
echo "$pass $fail $known_fail" > "$out/summary"
[[ $fail == 0 ]]
