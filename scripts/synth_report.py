#!/usr/bin/env python3
"""Storage and multiplier report from the coarse netlist."""
import json
import sys
from collections import defaultdict

STORAGE_LIMIT = 640_000
MULT_LIMIT = 32
WIDE = 12

FF_TYPES = {"$dff", "$adff", "$sdff", "$dffe", "$adffe", "$sdffe", "$sdffce",
            "$aldff", "$aldffe", "$dffsr", "$dffsre", "$ff"}


def is_const(bits):
    return all(isinstance(b, str) for b in bits)


def source(cell):
    return cell.get("attributes", {}).get("src", "?").split("|")[0]


def source_unit(cell):
    path = source(cell)
    return path.split("/")[1] if path.startswith("rtl/") else path


def main():
    with open(sys.argv[1]) as f:
        netlist = json.load(f)
    top = [m for m in netlist["modules"].values()
           if m.get("attributes", {}).get("top")]
    if len(top) != 1:
        print("synth: cannot find the flattened top module")
        return 1
    cells = top[0]["cells"]

    # Count memories, registers and multipliers
    mems = []
    ff_bits = defaultdict(int)
    mults = []
    for name, cell in cells.items():
        kind = cell["type"]
        params = cell["parameters"]
        if kind in ("$mem_v2", "$mem"):
            width = int(params["WIDTH"], 2)
            size = int(params["SIZE"], 2)
            mems.append((name, width, size, width * size))
        elif kind in FF_TYPES:
            ff_bits[source_unit(cell)] += int(params["WIDTH"], 2)
        elif kind == "$mul":
            conn = cell["connections"]
            a_const = is_const(conn["A"])
            b_const = is_const(conn["B"])
            mults.append((source(cell), len(conn["A"]), len(conn["B"]), a_const or b_const))

    print("Memories (RAM, ROM, register files inferred as arrays)")
    print(f"  {'bits':>8}  {'depth':>6} x {'width':<4} name")
    mem_total = 0
    for name, width, size, bits in sorted(mems, key=lambda m: -m[3]):
        mem_total += bits
        print(f"  {bits:8d}  {size:6d} x {width:<4d} {name}")
    print(f"  {mem_total:8d}  total in memories")

    print("Flip-flop bits by unit (all counted as storage, an upper bound)")
    ff_total = 0
    for unit, bits in sorted(ff_bits.items(), key=lambda u: -u[1]):
        ff_total += bits
        print(f"  {bits:8d}  {unit}")
    print(f"  {ff_total:8d}  total in flip-flops")

    storage = mem_total + ff_total
    print(f"Storage: {storage} bits against the limit of {STORAGE_LIMIT}")

    print("Multipliers (operand widths after width reduction)")
    real = 0
    for name, aw, bw, const in sorted(mults):
        counted = (not const) and aw >= WIDE and bw >= WIDE
        real += counted
        note = "constant operand" if const else ("counted" if counted else "below 12 bits")
        print(f"  {aw:3d} x {bw:<3d} {note:17s} {name}")
    print(f"Real multipliers of {WIDE} bits or wider: {real} against the limit of {MULT_LIMIT}")

    ok = storage <= STORAGE_LIMIT and real <= MULT_LIMIT
    print("synth: " + ("within targets" if ok else "OVER TARGET"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
