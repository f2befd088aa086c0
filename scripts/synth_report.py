#!/usr/bin/env python3
"""Storage, multiplier, macro and timing report of make synth."""
import argparse
import json
import re
import sys
from collections import defaultdict

STORAGE_LIMIT = 640_000
MULT_LIMIT = 32
WIDE = 12
MACRO_MIN_BITS = 4096
CLOCK_PS = 2170
WORST_PATHS = 20

FF_TYPES = {"$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce",
            "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff"}


class ReportError(Exception):
    pass


def is_const(bits):
    return all(isinstance(b, str) for b in bits)


def source(cell):
    return cell.get("attributes", {}).get("src", "?").split("|")[0]


def source_unit(cell):
    path = source(cell)
    return path.split("/")[1] if path.startswith("rtl/") else path


def top_cells(path):
    with open(path) as f:
        netlist = json.load(f)
    top = [m for m in netlist["modules"].values()
           if m.get("attributes", {}).get("top")]
    if len(top) != 1:
        raise ReportError(f"cannot find the flattened top module in {path}")
    return top[0]["cells"]


def coarse_section(path, lines):
    """Storage bits and multipliers of the coarse netlist; returns the arrays."""
    cells = top_cells(path)
    mems = []
    ff_bits = defaultdict(int)
    mults = []
    for name, cell in cells.items():
        kind = cell["type"]
        params = cell["parameters"]
        if kind in ("$mem_v2", "$mem"):
            width = int(params["WIDTH"], 2)
            size = int(params["SIZE"], 2)
            writable = int(params.get("WR_PORTS", "1"), 2) > 0
            mems.append((name, width, size, width * size, writable))
        elif kind in FF_TYPES:
            ff_bits[source_unit(cell)] += int(params["WIDTH"], 2)
        elif kind == "$mul":
            conn = cell["connections"]
            const = is_const(conn["A"]) or is_const(conn["B"])
            mults.append((source(cell), len(conn["A"]), len(conn["B"]), const))

    lines.append("Memories (RAM, ROM, register files inferred as arrays)")
    lines.append(f"  {'bits':>8}  {'depth':>6} x {'width':<4} name")
    mem_total = 0
    for name, width, size, bits, _ in sorted(mems, key=lambda m: -m[3]):
        mem_total += bits
        lines.append(f"  {bits:8d}  {size:6d} x {width:<4d} {name}")
    lines.append(f"  {mem_total:8d}  total in memories")

    lines.append("Flip-flop bits by unit (all counted as storage, an upper bound)")
    ff_total = 0
    for unit, bits in sorted(ff_bits.items(), key=lambda u: -u[1]):
        ff_total += bits
        lines.append(f"  {bits:8d}  {unit}")
    lines.append(f"  {ff_total:8d}  total in flip-flops")

    storage = mem_total + ff_total
    lines.append(f"Storage: {storage} bits against the limit of {STORAGE_LIMIT}")

    # Split the multipliers into counted, narrow and constant ones
    groups = {"counted": [], "narrow": [], "constant": []}
    for name, aw, bw, const in sorted(mults):
        if const:
            groups["constant"].append((name, aw, bw))
        elif aw >= WIDE and bw >= WIDE:
            groups["counted"].append((name, aw, bw))
        else:
            groups["narrow"].append((name, aw, bw))
    titles = {
        "counted": f"Real multipliers of {WIDE} bits or wider (operand widths after width reduction)",
        "narrow": f"Multipliers below {WIDE} bits (PSS, SSB and other narrow arithmetic)",
        "constant": "Multipliers by a constant (shifts and adds, not counted)",
    }
    for key in ("counted", "narrow", "constant"):
        lines.append(titles[key])
        for name, aw, bw in groups[key]:
            lines.append(f"  {aw:3d} x {bw:<3d} {name}")
        lines.append(f"  {len(groups[key])} in all")
    real = len(groups["counted"])
    lines.append(f"Real multipliers of {WIDE} bits or wider: {real} against the limit of {MULT_LIMIT}")

    problems = []
    if storage > STORAGE_LIMIT:
        problems.append(f"storage {storage} bits over {STORAGE_LIMIT}")
    if real > MULT_LIMIT:
        problems.append(f"{real} real multipliers over {MULT_LIMIT}")
    return problems, mems


def parse_timing(path):
    """Read the timing script's output; every line must be understood."""
    counts = {}
    macros = []
    paths = []
    ended = False
    patterns = {
        "count": re.compile(r"^(cells|macros|registers|excluded|reset_endpoints|reset_failing) (\d+)$"),
        "reset": re.compile(r"^reset_worst (-?\d+(?:\.\d+)?) (\S+) (\S+)$"),
        "macro": re.compile(r"^macro (\S+) (\S+)$"),
        "path": re.compile(r"^path (-?\d+(?:\.\d+)?) (\S+) (\S+)$"),
    }
    with open(path) as f:
        for number, line in enumerate(f, 1):
            line = line.rstrip("\n")
            if ended:
                raise ReportError(f"{path}:{number}: line after the end mark: {line}")
            if line == "end":
                ended = True
                continue
            match = patterns["count"].match(line)
            if match:
                counts[match.group(1)] = int(match.group(2))
                continue
            match = patterns["reset"].match(line)
            if match:
                counts["reset_worst"] = (float(match.group(1)), match.group(2), match.group(3))
                continue
            match = patterns["macro"].match(line)
            if match:
                macros.append((match.group(1), match.group(2)))
                continue
            match = patterns["path"].match(line)
            if match:
                paths.append((float(match.group(1)), match.group(2), match.group(3)))
                continue
            raise ReportError(f"{path}:{number}: unparsed line: {line}")
    for key in ("cells", "macros", "registers", "excluded", "reset_endpoints", "reset_failing"):
        if key not in counts:
            raise ReportError(f"{path}: no {key} line")
    if not ended:
        raise ReportError(f"{path}: no end mark, the timing run stopped early")
    if not paths:
        raise ReportError(f"{path}: no timed path")
    if counts["macros"] != len(macros):
        raise ReportError(f"{path}: {counts['macros']} macros counted, {len(macros)} listed")
    return counts, macros, paths


def parse_stat(path):
    """Local cells, area and submodules of every module in the flow's cell
    statistics. The design hierarchy section is not read."""
    modules = {}
    current = None
    listing = None
    header = re.compile(r"^=== \\?(.+) ===$")
    count = re.compile(r"^\s+(\d+)\s+(?:[\d.]+(?:E[+-]?\d+)?|-)\s+(cells|submodules)$")
    item = re.compile(r"^\s+(\d+)\s+(?:[\d.]+(?:E[+-]?\d+)?|-)\s{3}\\?(\S+)$")
    area = re.compile(r"^\s+Chip area for module '\\?(.+)':\s+([\d.]+)$")
    with open(path) as f:
        for line in f:
            line = line.rstrip("\n")
            match = header.match(line)
            if match:
                name = match.group(1)
                current = None
                if name != "design hierarchy":
                    current = modules.setdefault(name, {"cells": 0, "area": None, "subs": {}})
                listing = None
                continue
            if current is None:
                continue
            match = count.match(line)
            if match:
                listing = match.group(2)
                if listing == "cells":
                    current["cells"] = int(match.group(1))
                continue
            match = item.match(line)
            if match:
                if listing == "submodules":
                    current["subs"][match.group(2)] = int(match.group(1))
                continue
            listing = None
            match = area.match(line)
            if match:
                current["area"] = float(match.group(2))
    if not modules:
        raise ReportError(f"{path}: no module statistics")
    for name, module in modules.items():
        if module["area"] is None:
            raise ReportError(f"{path}: no chip area line for {name}")
    return modules


def module_totals(modules, name, seen=()):
    """Cells and area of a module with all of its submodules."""
    if name not in modules:
        raise ReportError(f"no cell statistics for module {name}")
    if name in seen:
        raise ReportError(f"module {name} contains itself")
    module = modules[name]
    cells, area = module["cells"], module["area"]
    for sub, number in module["subs"].items():
        sub_cells, sub_area = module_totals(modules, sub, seen + (name,))
        cells += number * sub_cells
        area += number * sub_area
    return cells, area


def unit_instances(netlist, modules, top="rfl_top"):
    """Instance names of the modules kept in the top of the flow's netlist."""
    instances = {}
    inside = False
    pattern = re.compile(r"^\s*\\?(\S+)\s+\\?(\S+)\s*\($")
    with open(netlist) as f:
        for line in f:
            if re.match(rf"^module\s+\\?{top}\b", line):
                inside = True
            elif inside and line.startswith("endmodule"):
                break
            elif inside:
                match = pattern.match(line)
                if match and match.group(1) in modules:
                    instances[match.group(2)] = match.group(1)
    if not instances and modules[top]["subs"]:
        raise ReportError(f"{netlist}: no instance of a kept module in {top}")
    return instances


def flow_memories(path):
    """Arrays the flow still infers: (bits, depth, width, writable)."""
    with open(path) as f:
        netlist = json.load(f)
    found = []
    for module in netlist["modules"].values():
        for cell in module["cells"].values():
            if not cell["type"].startswith("$mem"):
                continue
            params = cell["parameters"]
            width = int(params["WIDTH"], 2)
            size = int(params["SIZE"], 2)
            writable = int(params.get("WR_PORTS", "1"), 2) > 0
            found.append((size * width, size, width, writable, source(cell)))
    return found


def plain(name):
    """A flow name with the hierarchy of kept modules written like the rest."""
    return name.replace("\\", "").replace("/", ".")


def unit_of(pin):
    """First hierarchy level under rfl_top of a pin, or ports. A flip-flop whose
    name synthesis did not keep has no unit."""
    if "/" not in pin:
        return "ports"
    instance = plain(pin.rsplit("/", 1)[0])
    if "." in instance:
        return instance.split(".", 1)[0]
    return "(unnamed)" if instance.startswith("_") else "rfl_top"


def instance_of(pin):
    return plain(pin.rsplit("/", 1)[0]) if "/" in pin else pin


def macro_section(macros, arrays, lines):
    """Macro mapping table, and a check that every large array is mapped."""
    wrappers = defaultdict(lambda: {"cells": set(), "rows": 0, "cols": 0, "count": 0})
    for instance, cell in macros:
        match = re.match(r"^(.*)\.g_macros\.u_macros\.g_row\[(\d+)\]\.g_col\[(\d+)\]\.", plain(instance))
        if not match:
            raise ReportError(f"macro {instance} is not inside a RAM wrapper")
        entry = wrappers[match.group(1)]
        entry["cells"].add(cell)
        entry["rows"] = max(entry["rows"], int(match.group(2)) + 1)
        entry["cols"] = max(entry["cols"], int(match.group(3)) + 1)
        entry["count"] += 1

    shapes = {}
    for name, width, size, bits, writable in arrays:
        if name.endswith(".g_array.ram_mem"):
            shapes[name[:-len(".g_array.ram_mem")]] = (size, width, bits, writable)

    ok = True
    lines.append(f"Macro mapping (every writable array over {MACRO_MIN_BITS} bits)")
    lines.append(f"  {'depth':>6} x {'width':<4} {'macro':<20} {'rows':>4} x {'cols':<4} {'tiles':>5}  array")
    total = 0
    for wrapper in sorted(wrappers, key=lambda w: (-shapes.get(w, (0, 0, 0))[2], w)):
        entry = wrappers[wrapper]
        if len(entry["cells"]) != 1 or entry["count"] != entry["rows"] * entry["cols"]:
            raise ReportError(f"{wrapper}: macro grid is not a full grid of one macro")
        if wrapper not in shapes:
            raise ReportError(f"{wrapper}: no array of that name in the coarse netlist")
        size, width, _, _ = shapes[wrapper]
        total += entry["count"]
        lines.append(f"  {size:6d} x {width:<4d} {next(iter(entry['cells'])):<20} "
                     f"{entry['rows']:4d} x {entry['cols']:<4d} {entry['count']:5d}  {wrapper}")
    lines.append(f"  {total} macros in {len(wrappers)} arrays")
    for wrapper, (size, width, bits, writable) in sorted(shapes.items()):
        if writable and bits > MACRO_MIN_BITS and wrapper not in wrappers:
            lines.append(f"  NOT MAPPED: {wrapper} ({size} x {width})")
            ok = False
    for name, width, size, bits, writable in arrays:
        if writable and bits > MACRO_MIN_BITS and not name.endswith(".g_array.ram_mem"):
            lines.append(f"  NOT MAPPED, outside the wrappers: {name} ({size} x {width})")
            ok = False
    return ok


def timing_section(counts, paths, lines, unit_cells):
    worst = paths[0][0]
    failing = [p for p in paths if p[0] < 0]
    tns = sum(p[0] for p in failing)
    lines.append(f"Timing before placement at {CLOCK_PS} ps, slow corner (WC), data pins only")
    lines.append("  Resets are excluded: recovery and removal checks are not timed, and paths")
    lines.append("  from the reset synchronizer are left out, because the reset nets are not")
    lines.append("  buffered before placement. Wires have no parasitics yet.")
    lines.append(f"  worst setup slack: {worst:.1f} ps")
    lines.append(f"  endpoints timed: {len(paths)}, failing: {len(failing)}, "
                 f"total negative slack: {tns:.1f} ps")
    lines.append(f"  endpoints left out (not a data pin): {counts['excluded']}")
    lines.append(f"  left out: {counts['reset_endpoints']} endpoints reached from the reset "
                 f"synchronizer, {counts['reset_failing']} of them failing")
    if "reset_worst" in counts:
        slack, start, end = counts["reset_worst"]
        lines.append(f"    worst {slack:.1f} ps from {instance_of(start)} to {end}")

    units = defaultdict(list)
    for slack, start, end in paths:
        units[unit_of(end)].append((slack, start, end))
    lines.append("Worst setup slack by unit (endpoint's unit), with the unit's cells and area")
    lines.append("  (rfl_top holds the reset synchronizer and the glue between the units)")
    lines.append(f"  {'unit':<16} {'cells':>7} {'area um2':>10} {'endpoints':>9} {'failing':>7} "
                 f"{'worst ps':>9} {'TNS ps':>10}")
    ranked = sorted(units.items(), key=lambda u: u[1][0][0])
    for unit, unit_paths in ranked:
        unit_failing = [p for p in unit_paths if p[0] < 0]
        # Ports, unnamed flip-flops and instances flattened into rfl_top have no count
        if unit in unit_cells:
            cells, area = unit_cells[unit]
            size = f"{cells:7d} {area:10.1f}"
        else:
            size = f"{'-':>7} {'-':>10}"
        lines.append(f"  {unit:<16} {size} {len(unit_paths):9d} {len(unit_failing):7d} "
                     f"{unit_paths[0][0]:9.1f} {sum(p[0] for p in unit_failing):10.1f}")
    for unit in sorted(set(unit_cells) - set(units)):
        cells, area = unit_cells[unit]
        lines.append(f"  {unit:<16} {cells:7d} {area:10.1f} {0:9d} {0:7d} {'-':>9} {'-':>10}")

    lines.append("Worst path of each unit")
    for unit, unit_paths in ranked:
        slack, start, end = unit_paths[0]
        lines.append(f"  {unit:<16} {slack:8.1f} ps  from {instance_of(start)}")
        lines.append(f"  {'':<16} {'':8}     to   {end}")

    lines.append(f"Worst {WORST_PATHS} paths, by unit of the endpoint")
    worst_paths = paths[:WORST_PATHS]
    by_unit = defaultdict(list)
    for item in worst_paths:
        by_unit[unit_of(item[2])].append(item)
    for unit, unit_paths in sorted(by_unit.items(), key=lambda u: u[1][0][0]):
        lines.append(f"  {unit}")
        for slack, start, end in unit_paths:
            lines.append(f"    {slack:8.1f} ps  from {instance_of(start)}")
            lines.append(f"               to   {end}")
    return worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--coarse", required=True)
    parser.add_argument("--flow-mem")
    parser.add_argument("--stat")
    parser.add_argument("--netlist")
    parser.add_argument("--timing")
    parser.add_argument("--times", default="")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    lines = []
    problems = []
    worst = None
    try:
        coarse_problems, arrays = coarse_section(args.coarse, lines)
        problems += coarse_problems
        if args.timing:
            counts, macros, paths = parse_timing(args.timing)
            modules = parse_stat(args.stat)
            total_cells, total_area = module_totals(modules, "rfl_top")
            if total_cells != counts["cells"]:
                raise ReportError(f"{total_cells} cells in the statistics, {counts['cells']} timed")
            unit_cells = defaultdict(lambda: (0, 0.0))
            for instance, module in unit_instances(args.netlist, modules).items():
                unit = instance.split(".", 1)[0]
                cells, area = module_totals(modules, module)
                unit_cells[unit] = (unit_cells[unit][0] + cells, unit_cells[unit][1] + area)
            unit_cells["rfl_top"] = (modules["rfl_top"]["cells"], modules["rfl_top"]["area"])
            lines.append("")
            lines.append("Flow synthesis for ASAP7 at 460.8 MHz")
            # The timer counts the macros among the registers
            lines.append(f"  cells: {counts['cells']} (of which {counts['macros']} macros, "
                         f"{counts['registers'] - counts['macros']} flip-flops)")
            lines.append(f"  cell area: {total_area:.1f} um2, macros included")
            for bits, size, width, writable, src in sorted(flow_memories(args.flow_mem), reverse=True):
                if writable and bits > MACRO_MIN_BITS:
                    lines.append(f"  NOT MAPPED in the flow: {size} x {width} from {src}")
                    problems.append("an array over 4,096 bits is left in the flow's netlist")
            if not macro_section(macros, arrays, lines):
                problems.append("an array over 4,096 bits is not on macros")
            worst = timing_section(counts, paths, lines, unit_cells)
        if args.times:
            lines.append("Wall time: " + args.times)
    except (ReportError, OSError, ValueError, KeyError) as error:
        problems.append(f"report failed: {error}")

    if problems:
        lines.append("synth: FAILED: " + "; ".join(problems))
    elif worst is None:
        lines.append("synth: done, within the storage and multiplier targets (no timing run)")
    else:
        lines.append("synth: done, within the storage and multiplier targets, worst setup slack "
                     f"{worst:.1f} ps before placement")
    text = "\n".join(lines) + "\n"
    with open(args.out, "w") as f:
        f.write(text)
    sys.stdout.write(text)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
