#!/usr/bin/env python3
"""Report coverage per unit from a merged Verilator coverage database.

  coverage_report.py MERGED.dat OUTDIR [UNIT ...]

Points of the same source location are merged over every instance and run.
Line, branch and toggle figures are given per unit, every line point and
functional bin that no run hit is listed in OUTDIR, and the exit status is 1
when a named unit has no figure or is below 90 % of its line points, when no
covergroup was sampled, or when a functional bin was never hit.
"""
import collections
import os
import re
import sys

LINE_TARGET = 90.0


def parse(path):
    points = []
    with open(path, encoding="latin-1") as f:
        for text in f:
            match = re.match(r"C '(.*)' (\d+)\s*$", text)
            if not match:
                continue
            fields = {}
            for pair in match.group(1).split("\x01"):
                if "\x02" in pair:
                    key, value = pair.split("\x02", 1)
                    fields[key] = value
            points.append((fields, int(match.group(2))))
    return points


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/(\w+)/(\w+)\.v$", path)
    if not match:
        return None
    folder, name = match.groups()
    if name.startswith("rfl_chest_pdcch"):
        return "pdcch"
    return folder


def expand(span, line):
    lines = set()
    for part in (span or line).split(","):
        if "-" in part:
            first, last = part.split("-")
            lines.update(range(int(first), int(last) + 1))
        elif part:
            lines.add(int(part))
    return lines


def main():
    if len(sys.argv) < 3:
        print(__doc__)
        return 2
    database, outdir, expected = sys.argv[1], sys.argv[2], sys.argv[3:]
    points = parse(database)
    if not points:
        print(f"coverage: FAILED, no points in {database}")
        return 1

    # Merge each source location over instances and runs
    merged = collections.defaultdict(int)
    info = {}
    for fields, count in points:
        page = fields.get("page", "")
        kind = page.split("/")[0]
        if kind in ("v_line", "v_branch", "v_toggle"):
            unit = unit_of(fields.get("f", ""))
            if unit is None:
                continue
            key = (kind, fields["f"], fields.get("l"), fields.get("n"), fields.get("o"))
            info[key] = (unit, expand(fields.get("S"), fields.get("l", "")))
        elif kind in ("v_covergroup", "v_user"):
            name = fields.get("h", "").split(".")
            label = ".".join(name[-3:]).replace("__vlAnonCG_", "") if kind == "v_covergroup" else name[-1]
            key = (kind, label)
            info[key] = (None, None)
        else:
            continue
        merged[key] += count

    # Figures per unit
    totals = collections.defaultdict(lambda: collections.Counter())
    unhit = collections.defaultdict(list)
    for key, count in merged.items():
        kind = key[0]
        unit, span = info[key]
        if unit is None:
            continue
        totals[unit][kind] += 1
        totals[unit][kind + "_hit"] += count > 0
        if kind == "v_line" and count == 0:
            unhit[key[1]].append((min(span), max(span)))

    report = []
    failed = False
    report.append(f"{'unit':<14}{'lines':>16}{'branches':>16}{'toggles':>18}")
    for unit in sorted(totals):
        figures = []
        for kind in ("v_line", "v_branch", "v_toggle"):
            total, hit = totals[unit][kind], totals[unit][kind + "_hit"]
            figures.append((hit, total, 100.0 * hit / total if total else 100.0))
        if figures[0][2] < LINE_TARGET:
            failed = True
        report.append(f"{unit:<14}" + "".join(f"{h:>7}/{t:<5} {p:5.1f}%" for h, t, p in figures))

    for unit in expected:
        if unit not in totals:
            report.append(f"{unit:<14}no figure, its list was not run")
            failed = True

    # Line points that no run hit, with their source lines
    with open(os.path.join(outdir, "unhit_lines.txt"), "w") as f:
        for path in sorted(unhit):
            spans = sorted(set(unhit[path]))
            f.write(f"{path}: " + ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in spans) + "\n")

    # Functional bins and cover properties
    bins = sorted((key[1], count) for key, count in merged.items() if key[0] in ("v_covergroup", "v_user"))
    unhit_bins = [name for name, count in bins if count == 0]
    with open(os.path.join(outdir, "functional.txt"), "w") as f:
        for name, count in bins:
            f.write(f"{count:>10}  {name}\n")
    report.append(f"functional bins and cover properties: {len(bins) - len(unhit_bins)} of {len(bins)} hit")
    for name in unhit_bins:
        report.append(f"  never hit: {name}")
    if not any(key[0] == "v_covergroup" for key in merged):
        report.append("no covergroup was sampled, so no top-level line ran")
        failed = True
    if unhit_bins:
        failed = True

    with open(os.path.join(outdir, "report.txt"), "w") as f:
        f.write("\n".join(report) + "\n")
    for text in report:
        print(f"coverage: {text}")
    print(f"coverage: unhit lines in {os.path.join(outdir, 'unhit_lines.txt')}")
    if failed:
        print(f"coverage: FAILED, a unit missing or below {LINE_TARGET:.0f} % of its line points, "
              "or a functional bin not sampled")
        return 1
    print("coverage: every unit at or above the line target and every bin hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
