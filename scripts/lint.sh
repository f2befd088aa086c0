#!/usr/bin/env bash
# Lint every shipped build with Verilator -Wall and slang
set -u
cd "$(dirname "$0")/.."
fail=0

# Waivers, each with its reason:
#   UNUSEDPARAM: the shared include files define constants that a given
#   module need not use.
VL_WAIVE=(-Wno-UNUSEDPARAM)

lint_build() {
  local top=$1 flist=$2
  echo "lint: $top ($flist)"
  if ! verilator --lint-only -Wall "${VL_WAIVE[@]}" -Irtl/include -f "$flist" --top-module "$top" 2>&1; then
    echo "lint: verilator FAILED on $top"
    fail=1
  fi
  local log
  log=$(mktemp)
  if ! slang -Irtl/include -f "$flist" --top "$top" -Wextra > "$log" 2>&1 || grep -q "warning:" "$log"; then
    cat "$log"
    echo "lint: slang FAILED on $top"
    fail=1
  fi
  rm -f "$log"
}

lint_build rfl_top rtl/rfl_top.f
for f in rtl/*/rfl_*.f; do
  unit=$(basename "$f" .f)
  [[ "$unit" == rfl_top ]] && continue
  lint_build "$unit" "$f"
done

if [[ $fail != 0 ]]; then
  echo "lint: FAILED"
  exit 1
fi
echo "lint: clean"
