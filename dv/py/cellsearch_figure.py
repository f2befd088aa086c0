#!/usr/bin/env python3
"""Sum the cell-search captures of the cellsearch_* test logs into the target figure."""

import argparse
import glob
import os
import re
import sys

CAPTURES = 100
TARGET = 95
LINE = re.compile(r"^\[\d+\] CAPTURE (\d+) +(HIT|MISS) (.*)$")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("folder", help="folder with the cellsearch_*.log files of one run")
    args = parser.parse_args()

    logs = sorted(glob.glob(os.path.join(args.folder, "cellsearch_*.log")))
    if not logs:
        print(f"cellsearch_figure: FAIL, no cellsearch_*.log in {args.folder}")
        return 1
    results = {}
    problems = []
    for log in logs:
        name = os.path.basename(log)
        passed = False
        with open(log, errors="replace") as handle:
            for text in handle:
                text = text.rstrip("\n")
                if text.startswith("TEST PASSED"):
                    passed = True
                match = LINE.match(text)
                if not match:
                    continue
                number = int(match.group(1))
                if number in results:
                    problems.append(f"capture {number} appears twice ({name})")
                results[number] = (match.group(2) == "HIT", match.group(3), name)
        if not passed:
            problems.append(f"{name} did not pass, so its captures ran with a protocol error or did not finish")

    missing = [n for n in range(CAPTURES) if n not in results]
    if missing:
        problems.append(f"{len(missing)} captures missing: {missing[:20]}")
    hits = sum(1 for hit, _, _ in results.values() if hit)
    for number in sorted(results):
        hit, detail, name = results[number]
        if not hit:
            print(f"miss: capture {number} ({name}): {detail}")
    for problem in problems:
        print(f"problem: {problem}")
    print(f"cellsearch_figure: {hits} of {CAPTURES} captures correct (target {TARGET}), "
          f"{len(results)} captures reported by {len(logs)} logs")
    if problems:
        print("cellsearch_figure: FAIL")
        return 1
    if hits < TARGET:
        print("cellsearch_figure: FAIL, target missed")
        return 3
    print("cellsearch_figure: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
