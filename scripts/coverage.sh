#!/usr/bin/env bash
# Coverage builds, runs, merge and report
#
# COV_UNITS chooses the unit lists (default every unit) and COV_TOP_LIST the
# top-level list (default dv/tb/tests.txt, empty for none). COV_BUILD=0 runs
# the binaries of an earlier build. Runs go in parallel (RUN_JOBS). A failing
# run still adds its database when it wrote one.
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
cov=$build/cov
units=${COV_UNITS:-${UNITS:-}}
top_list=${COV_TOP_LIST-dv/tb/tests.txt}
rm -rf "$cov/runs"
mkdir -p "$cov/runs"

for tool in verilator verilator_coverage python3; do
  if ! command -v $tool > /dev/null; then
    echo "coverage: FAILED, $tool not found"
    exit 1
  fi
done

# Build a binary unless an earlier one is to be run
build_binary() {
  if [[ ${COV_BUILD:-1} == 0 && -x $1 ]]; then
    echo "coverage: running the earlier build $1"
    return 0
  fi
  echo "coverage: building $1"
  make --no-print-directory BUILD="$build" "$1" > /dev/null
}

# Build and run each unit's list
for unit in $units; do
  build_binary "$cov/unit_$unit/Vtb" || {
    echo "coverage: FAILED, $unit did not build"
    exit 1
  }
  mkdir -p "$cov/runs/$unit"
  echo "coverage: running $unit"
  COVERAGE_DIR=$(realpath "$cov/runs/$unit") scripts/run_tests.sh "$cov/unit_$unit/Vtb" \
    "dv/unit/$unit/tests.txt" "$cov/unit_$unit" | tail -n 1
done

# Build and run the top-level list
if [[ -n $top_list ]]; then
  build_binary "$cov/top/Vtb" || {
    echo "coverage: FAILED, the top level did not build"
    exit 1
  }
  mkdir -p "$cov/runs/top"
  echo "coverage: running $top_list"
  COVERAGE_DIR=$(realpath "$cov/runs/top") scripts/run_tests.sh "$cov/top/Vtb" "$top_list" \
    "$cov/top" | tail -n 1
fi

# Merge, annotate and report
mapfile -t databases < <(find "$cov/runs" -name "*.dat" | sort)
if [[ ${#databases[@]} == 0 ]]; then
  echo "coverage: FAILED, no run wrote a coverage database"
  exit 1
fi
echo "coverage: merging ${#databases[@]} databases"
verilator_coverage --write "$cov/merged.dat" "${databases[@]}" > "$cov/merge.log" 2>&1 || {
  echo "coverage: FAILED, verilator_coverage could not merge (see $cov/merge.log)"
  exit 1
}
rm -rf "$cov/annotated"
verilator_coverage --annotate "$cov/annotated" --annotate-min 1 "$cov/merged.dat" >> "$cov/merge.log" 2>&1
# shellcheck disable=SC2086
python3 scripts/coverage_report.py "$cov/merged.dat" "$cov" ${UNITS:-}
