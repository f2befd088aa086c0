#!/usr/bin/env python3
"""Draw one-line RTL faults and run each against its unit's test.

  mutants.py draw UNIT COUNT   append COUNT rows for UNIT to the table
  mutants.py run [ID ...]      apply every row (or the named rows) of an
                               enabled unit to a copy of the tree and run
                               the unit's test on it, MUTANT_JOBS rows at a
                               time (default the core count)

A row's test is a make target that runs its unit's list (test-UNIT), or
test-UNIT/NAME for the one line NAME of that list. A row whose note reads
"equivalent: COMMAND" may survive only if COMMAND, an equivalence proof,
passes. The proof runs first, and the unit's test runs only when the proof
fails, so a proved row is never built. A row whose note starts with
"waived:" may survive (at most two in the table, each with its reason). A
row whose note starts with "known:" is a listed survivor that no test or
proof settles yet, and it is counted apart without failing the run.

The table (dv/mutants/mutants.tsv) is committed before any run. Lines are
drawn with shuf from a fixed random source, so a draw can be repeated.
"""
import os
import random
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor, as_completed

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
ENABLED = os.path.join(ROOT, "dv", "mutants", "units.txt")
WORK = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutants")
SEED = "rafaela-ofdm-mutants"

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    (r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    (r"(?<=[\w)\]]) >= (?=[\w(])", " > "),
    (r"(?<=[\w)\]]) > (?=[\w(])", " >= "),
    (r"(?<=[\w)\]]) < (?=[\w(])", " <= "),
    (r"\(!(?=[\w(])", "("),
    (r"(?<=[\s(])~(?=[\w(])", ""),
    (r"(?<=[\w)\]]) & (?=[\w(])", " | "),
    (r"(?<=[\w)\]]) \| (?=[\w(])", " & "),
    (r"(?<=[\w)\]]) \^ (?=[\w(])", " & "),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
]

HEADER = "id\tunit\tfile\tline\told\tnew\ttest\tnote"


# Units whose files live in another unit's folder: file list and file prefix
FILE_LISTS = {"pdcch": ("rtl/chest/rfl_chest_pdcch.f", "rtl/chest/rfl_chest_pdcch")}


def unit_files(unit):
    flist, prefix = FILE_LISTS.get(unit, (f"rtl/{unit}/rfl_{unit}.f", f"rtl/{unit}/"))
    files = []
    with open(os.path.join(ROOT, flist)) as f:
        for entry in f:
            entry = entry.strip()
            if entry.startswith(prefix) and entry.endswith(".v"):
                files.append(entry)
    return files


def candidate_lines(unit):
    lines = []
    for path in unit_files(unit):
        with open(os.path.join(ROOT, path)) as f:
            for number, text in enumerate(f, 1):
                code = text.split("//")[0]
                if not code.strip() or re.match(r"\s*(localparam|parameter|input|output|wire|reg|for\b|`)", code):
                    continue
                if any(re.search(pattern, code) for pattern, _ in OPERATORS):
                    lines.append(f"{path}:{number}")
    return lines


def read_table():
    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as f:
            for text in f.read().splitlines()[1:]:
                if text.strip():
                    rows.append(text.split("\t"))
    return rows


def draw(unit, count):
    rows = read_table()
    taken = {(r[2], r[3]) for r in rows}
    pool = "\n".join(candidate_lines(unit)) + "\n"
    source = random.Random(f"{SEED}-{unit}").randbytes(1 << 16)
    with open(os.path.join(ROOT, "build", "shuf_source"), "wb") as f:
        f.write(source)
    shuffled = subprocess.run(
        ["shuf", "--random-source", os.path.join(ROOT, "build", "shuf_source")],
        input=pool, capture_output=True, text=True, check=True).stdout.split()
    next_id = max([int(r[0][1:]) for r in rows] + [0]) + 1
    added = 0
    for entry in shuffled:
        if added == count:
            break
        path, number = entry.rsplit(":", 1)
        if (path, number) in taken:
            continue
        with open(os.path.join(ROOT, path)) as f:
            text = f.read().splitlines()[int(number) - 1]
        code = text.split("//")[0]
        for pattern, replacement in OPERATORS:
            match = re.search(pattern, code)
            if match:
                new = code[:match.start()] + replacement + code[match.end():]
                rows.append([f"m{next_id:02d}", unit, path, number, code.strip(),
                             new.strip(), f"test-{unit}", ""])
                next_id += 1
                added += 1
                break
    with open(TABLE, "w") as f:
        f.write(HEADER + "\n")
        for row in rows:
            f.write("\t".join(row) + "\n")
    print(f"mutants: drew {added} rows for {unit}")


def run_one(row):
    ident, unit, path, number, old, new, test, note = row

    # Settle an equivalent row by its proof; test it only when the proof fails
    proof_failed = False
    if note.startswith("equivalent:"):
        if prove(ident, note):
            return ident, "equivalent, proved before testing", note
        proof_failed = True

    outcome = mutate_and_test(row)
    if proof_failed:
        outcome += ", proof failed"
    return ident, outcome, note


def mutate_and_test(row):
    ident, unit, path, number, old, new, test, note = row
    copy = os.path.join(WORK, ident)
    shutil.rmtree(copy, ignore_errors=True)
    os.makedirs(copy)
    for item in ("rtl", "dv", "scripts", "Makefile"):
        source = os.path.join(ROOT, item)
        target = os.path.join(copy, item)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy(source, target)
    target = os.path.join(copy, path)
    with open(target) as f:
        lines = f.read().splitlines(keepends=True)
    # Follow a line that moved; it is gone when its text is not found once
    index = int(number) - 1
    if index >= len(lines) or old not in lines[index]:
        found = [i for i, text in enumerate(lines) if old in text]
        if len(found) != 1:
            return "line gone"
        index = found[0]
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as f:
        f.writelines(lines)
    # Build with the unit builds' options, so that ccache, where installed,
    # supplies every file that the fault leaves unchanged. The rows run at a
    # low priority beside the tests, so their runs get a long wall-time limit.
    env = dict(os.environ, STOP_ON_FAIL="1", VL_BUILD_JOBS="2", RUN_TIMEOUT="3600")

    # Drop the calling make's flags, which would carry its BUILD into the copy
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "BUILD"):
        env.pop(name, None)
    if "/" in test:
        # Run one line of the unit's list, named after the slash
        name = test.split("/", 1)[1]
        unit_list = os.path.join(copy, "dv", "unit", unit, "tests.txt")
        with open(unit_list) as f:
            chosen = [text for text in f if text.split() and text.split()[0] in (name, name + ":known")]
        if len(chosen) != 1:
            return f"test {name} not found once in the {unit} list"

        # Keep the list in the unit folder, so that known-issue names still apply
        with open(os.path.join(copy, "dv", "unit", unit, f"{ident}_tests.txt"), "w") as f:
            f.writelines(chosen)
        result = subprocess.run(["make", "--no-print-directory", "-C", copy, "BUILD=build",
                                 f"build/unit_{unit}/Vtb"], capture_output=True, text=True, env=env)
        if result.returncode == 0:
            result = subprocess.run(["scripts/run_tests.sh", f"build/unit_{unit}/Vtb",
                                     f"dv/unit/{unit}/{ident}_tests.txt", f"build/unit_{unit}"],
                                    cwd=copy, capture_output=True, text=True, env=env)
    else:
        result = subprocess.run(["make", "--no-print-directory", "-C", copy, "BUILD=build", test],
                                capture_output=True, text=True, env=env)
    log = result.stdout + result.stderr
    with open(os.path.join(WORK, f"{ident}.log"), "w") as f:
        f.write(log)
    runs = os.path.join(copy, "build", f"unit_{unit}")
    if not os.path.exists(os.path.join(runs, "Vtb")):
        return "build error"
    if result.returncode == 0:
        return "survived"
    outcomes = []
    for name in os.listdir(runs):
        if name.endswith(".result"):
            with open(os.path.join(runs, name)) as f:
                outcomes.append(f.read().split()[0])
    if "fail" in outcomes:
        return "killed"
    return "timed out" if "timeout" in outcomes else "test error"


def prove(ident, note):
    """Run the equivalence proof that the row's note names."""
    command = note[len("equivalent:"):].strip()
    result = subprocess.run(command, shell=True, cwd=ROOT, capture_output=True, text=True)
    with open(os.path.join(WORK, f"{ident}.proof.log"), "w") as f:
        f.write(result.stdout + result.stderr)
    return result.returncode == 0


def run(only=None):
    if not os.path.exists(ENABLED):
        print("mutants: no enabled units list")
        return 1
    with open(ENABLED) as f:
        enabled = {u.strip() for u in f if u.strip() and not u.startswith("#")}
    table = read_table()
    rows = [r for r in table if r[1] in enabled and (not only or r[0] in only)]
    if not rows:
        print("mutants: no rows for the enabled units")
        return 1

    # Allow two waivers in the whole table
    waived = [r[0] for r in table if r[7].startswith("waived:")]
    if len(waived) > 2:
        print(f"mutants: {len(waived)} rows waived ({', '.join(waived)}), at most two are allowed")
        return 1
    idle = [r[0] for r in table if r[1] not in enabled and (not only or r[0] in only)]
    if idle:
        print(f"mutants: {len(idle)} rows of units not enabled, not run ({', '.join(idle)})")
    # Start the waived rows first, because they run their unit's whole test
    # list, then the proofs, which are short
    rows.sort(key=lambda r: 0 if r[7].startswith("waived:") else 1 if r[7] else 2)
    os.makedirs(WORK, exist_ok=True)
    print(f"mutants: running {len(rows)} rows for {', '.join(sorted(enabled))}", flush=True)
    jobs = int(os.environ.get("MUTANT_JOBS", os.cpu_count() or 2))
    counts = {"killed": 0, "proved": 0, "waived": 0, "known": 0, "failed": 0}
    failed = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        # Report each row as it finishes
        futures = {pool.submit(run_one, row): row for row in rows}
        for done in as_completed(futures):
            # Count a row whose run raised as failed, and go on with the others
            try:
                ident, outcome, note = done.result()
            except Exception as error:
                ident, note = futures[done][0], futures[done][7]
                outcome = f"run error ({type(error).__name__}: {error})"
            if outcome.startswith("killed"):
                counts["killed"] += 1
            elif outcome.startswith("equivalent"):
                counts["proved"] += 1
            elif outcome == "survived" and note.startswith("waived:"):
                counts["waived"] += 1
            elif outcome == "survived" and note.startswith("known:"):
                counts["known"] += 1
            else:
                counts["failed"] += 1
                failed.append(ident)
            print(f"mutants: {ident} {outcome}{' (' + note + ')' if note else ''}", flush=True)

    # Count the rows by outcome; a waived row that survives passes
    print(f"mutants: {len(rows)} rows, {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['known']} known survivors, {counts['failed']} failed"
          f"{' (' + ', '.join(sorted(failed)) + ')' if failed else ''}")
    return 1 if failed else 0


def main():
    if len(sys.argv) >= 2 and sys.argv[1] == "draw":
        draw(sys.argv[2], int(sys.argv[3]))
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
