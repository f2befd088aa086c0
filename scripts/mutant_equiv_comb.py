#!/usr/bin/env python3
"""Prove a mutant in one module combinationally equivalent.

  mutant_equiv_comb.py ID MODULE [FILE ...]

The row ID is applied to a copy of the RTL. Yosys matches every signal of
MODULE in the original and the mutated copy (equiv_make) and proves each pair
equal with the registers as cut points (equiv_simple), which holds for every
state. PASS only when every $equiv cell is proven.

MODULE is read from the mutated file alone, or together with the files of
its submodules (paths under rtl/) when they are given. The hierarchy is then
flattened and memories become registers, so they are cut points as well.
"""
import os
import shutil
import subprocess
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from mutant_equiv import ROOT, TABLE, apply_mutant, find_row  # noqa: E402

WORK = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutant_equiv_comb")


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    ident, module, extra = sys.argv[1], sys.argv[2], sys.argv[3:]
    row = find_row(ident, TABLE)
    if row is None:
        print(f"mutant_equiv_comb: {ident}: no such row, FAIL")
        return 1
    _, unit, path, number, old, new = row[:6]
    work = os.path.join(WORK, ident)
    shutil.rmtree(work, ignore_errors=True)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(work, side, "rtl"))
    if not apply_mutant(os.path.join(work, "gate"), path, number, old, new):
        print(f"mutant_equiv_comb: {ident}: line gone, FAIL")
        return 1
    print(f"mutant_equiv_comb: {ident}: {path}:{number} in {module}")

    # Match and prove every signal of the two copies
    script = []
    for side in ("gold", "gate"):
        files = " ".join(f"{side}/{name}" for name in [path] + extra)
        script += [f"read_slang -I{side}/rtl/include {files} --top {module}", "proc"]
        if extra:
            script += ["flatten", "memory", "opt_clean"]
        script += ["opt_clean", f"rename {module} {side}", f"design -stash {side}"]
    script += ["design -copy-from gold -as gold gold", "design -copy-from gate -as gate gate",
               "async2sync", "equiv_make gold gate equiv", "hierarchy -top equiv", "equiv_simple",
               "equiv_status -assert"]
    result = subprocess.run(["yosys", "-q", "-l", "equiv.log", "-p", "; ".join(script)],
                            cwd=work, capture_output=True, text=True,
                            env=dict(os.environ, TMPDIR="/tmp"))
    with open(os.path.join(work, "equiv.log")) as f:
        status = [line for line in f if "Found" in line and "$equiv" in line]
    for line in status:
        print(f"mutant_equiv_comb: {ident}: {line.strip()}")
    if result.returncode != 0 or not status:
        print(f"mutant_equiv_comb: {ident} FAIL")
        return 1
    print(f"mutant_equiv_comb: {ident} PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
