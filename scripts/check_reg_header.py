#!/usr/bin/env python3
"""Check the C register header against the Verilog register include and the
register tables of the interface specification."""

import pathlib
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = pathlib.Path(__file__).resolve().parent.parent
REGS_VH = ROOT / "rtl" / "include" / "rfl_regs.vh"
DEFS_VH = ROOT / "rtl" / "include" / "rfl_defs.vh"
HEADER = ROOT / "sw" / "rfl_regs.h"
SPEC = ROOT / "doc" / "interface.rst"

VH_PARAM = re.compile(
    r"^localparam\s+(?:integer|\[(\d+):0\])\s+(\w+)\s*=\s*"
    r"(?:(\d+)'([hdb])([0-9A-Fa-f_]+)|(\d+))\s*;\s*(//.*)?$"
)
H_DEFINE = re.compile(r"^#define\s+(\w+)\s+\(?\s*(0[xX][0-9A-Fa-f]+|\d+)[uU]?\s*\)?\s*$")
H_COMMENT = re.compile(r"^/\*.*\*/$")
GUARD = "RFL_REGS_H"

# Header prefix of the field defines of each register, by register name with
# its index written as n
FIELD_PREFIX = {
    "CTRL": "RFL_CTRL_",
    "STATE": "RFL_STATE_",
    "CARRIER": "RFL_CARRIER_",
    "SLIP": "RFL_SLIP_",
    "ING_CTRL": "RFL_ING_",
    "JOB_FLAGS": "RFL_JF_",
    "JOB_SSB": "RFL_RECT_",
    "JOB_CORESETn": "RFL_RECT_",
    "JOB_CSn_PDCCH": "RFL_JCP_",
    "STATUS_BEATS": "RFL_SB_",
    "PD_RMn": "RFL_RECT_",
    "PD_DMRS": "RFL_PDD_",
    "SSB_CFG": "RFL_SSBC_",
    "SEARCH": "RFL_SEARCH_",
    "SEARCH_THRESH": "RFL_SRT_",
    "SSB_SERV": "RFL_SERV_",
    "NBRn_CELL": "RFL_NBR_",
    "PEAKn_CELL": "RFL_PKC_",
    "MEASc_STATUS": "RFL_MST_",
    "TRK_CTRL": "RFL_TRC_",
    "TRK_STATE": "RFL_TRS_",
}

# Fields without a define of their own: the only field of a register, from
# bit 0, and the I and Q halves of a DC estimate
FIELD_ALONE = {
    ("WINDOW", "W"),
    ("DC_ESTn", "I"),
    ("DC_ESTn", "Q"),
    ("PD_NID", "N_ID"),
    ("SEARCH_DET", "DET_THRESH"),
    ("SSB_SHARE", "SHARE"),
}

# Field names that the header writes without underscores
FIELD_ALIAS = {"N_ID": "NID", "N_ID2": "NID2"}

# Reset values the specification gives in words, not checked here
RESET_PROSE = {"TRK_CTRL"}

# Register groups laid out as an array of blocks
GROUPS = ("PEAK", "MEAS", "NBR")


def fail(message):
    print(f"check_reg_header: FAIL: {message}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing file {path.relative_to(ROOT)}")
    return path.read_text().splitlines()


def vh_value(match):
    if match.group(6) is not None:
        return int(match.group(6))
    base = {"h": 16, "d": 10, "b": 2}[match.group(4)]
    value = int(match.group(5).replace("_", ""), base)
    width = int(match.group(3))
    if value >= 1 << width:
        fail(f"{match.group(2)} does not fit its literal width")
    return value


def parse_regs_vh():
    params = {}
    for number, line in enumerate(read_lines(REGS_VH), 1):
        text = line.strip()
        if not text or text.startswith("//"):
            continue
        match = VH_PARAM.match(text)
        if not match:
            fail(f"{REGS_VH.name}:{number}: line not understood: {text}")
        name = match.group(2)
        if name in params:
            fail(f"{REGS_VH.name}:{number}: {name} defined twice")
        params[name] = vh_value(match)
    return params


def parse_status_codes():
    codes = {}
    for number, line in enumerate(read_lines(DEFS_VH), 1):
        text = line.strip()
        if not re.match(r"^localparam\s+\[\d+:0\]\s+RFL_STAT_", text):
            continue
        match = VH_PARAM.match(text)
        if not match:
            fail(f"{DEFS_VH.name}:{number}: status code line not understood: {text}")
        codes[match.group(2)] = vh_value(match)
    if not codes:
        fail(f"no status codes found in {DEFS_VH.name}")
    return codes


# Register-group counts that the header repeats from the widths include
GROUP_COUNTS = ("RFL_NNBR", "RFL_NPEAK", "RFL_NMEAS")
DEFS_INT = re.compile(r"^localparam\s+integer\s+(\w+)\s*=\s*(\w+)(?:\s*\+\s*(\d+))?\s*;")


def parse_group_counts():
    values = {}
    for line in read_lines(DEFS_VH):
        match = DEFS_INT.match(line.strip())
        if not match:
            continue
        name, base, add = match.groups()
        if base.isdigit():
            value = int(base)
        elif base in values:
            value = values[base]
        else:
            continue
        values[name] = value + int(add or 0)
    counts = {}
    for name in GROUP_COUNTS:
        if name not in values:
            fail(f"{name} not found in {DEFS_VH.name}")
        counts[name] = values[name]
    return counts


def parse_header():
    defines = {}
    guard_open = False
    guard_closed = False
    for number, line in enumerate(read_lines(HEADER), 1):
        text = line.strip()
        if not text or H_COMMENT.match(text):
            continue
        if text == f"#ifndef {GUARD}":
            guard_open = True
            continue
        if text == f"#define {GUARD}":
            continue
        if text.startswith("#endif"):
            guard_closed = True
            continue
        match = H_DEFINE.match(text)
        if not match:
            fail(f"{HEADER.name}:{number}: line not understood: {text}")
        name = match.group(1)
        if name in defines:
            fail(f"{HEADER.name}:{number}: {name} defined twice")
        defines[name] = int(match.group(2), 0)
    if not (guard_open and guard_closed):
        fail(f"{HEADER.name}: include guard {GUARD} missing")
    return defines


def parse_spec_tables():
    """Rows (offset, name, access, function) of every register table."""
    rows = []
    tables = 0
    lines = read_lines(SPEC)
    index = 0
    while index < len(lines):
        if not lines[index].strip().startswith(".. list-table::"):
            index += 1
            continue
        index += 1
        cells = []
        table = []
        while index < len(lines) and (not lines[index].strip() or lines[index].startswith(" ")):
            text = lines[index].strip()
            if text.startswith("* - "):
                if cells:
                    table.append(cells)
                cells = [text[4:].strip()]
            elif text.startswith("- ") and cells:
                cells.append(text[2:].strip())
            elif text == "-" and cells:
                cells.append("")
            elif text and cells:
                cells[-1] = f"{cells[-1]} {text}"
            index += 1
        if cells:
            table.append(cells)
        if table and table[0] == ["Offset", "Name", "Access", "Function"]:
            tables += 1
            for row in table[1:]:
                if len(row) != 4:
                    fail(f"{SPEC.name}: register row not understood: {row}")
                rows.append(row)
    if tables == 0:
        fail(f"no register table found in {SPEC.name}")
    return rows


def expand_names(text):
    """NAME, NAME or NAME0 to NAME3 as a list; ends only when they differ in stem."""
    if " to " in text:
        first, last = [part.strip() for part in text.split(" to ")]
        first_parts = re.split(r"(\d+)", first)
        last_parts = re.split(r"(\d+)", last)
        differ = [i for i, (a, b) in enumerate(zip(first_parts, last_parts)) if a != b]
        if len(first_parts) == len(last_parts) and len(differ) == 1 and differ[0] % 2 == 1:
            position = differ[0]
            names = []
            for number in range(int(first_parts[position]), int(last_parts[position]) + 1):
                parts = list(first_parts)
                parts[position] = str(number)
                names.append("".join(parts))
            return names, True
        return [first, last], False
    return [part.strip() for part in text.split(",")], True


def expand_offsets(text, count, complete):
    if " to " in text:
        first, last = [int(part, 16) for part in text.split(" to ")]
        if not complete:
            return [first, last]
        if count < 2:
            fail(f"{SPEC.name}: offset range {text} for one name")
        step = (last - first) // (count - 1)
        return [first + step * number for number in range(count)]
    return [int(part.strip(), 16) for part in text.split(",")]


def register_key(name):
    return re.sub(r"(?<=[A-Z_])\d+(?=_|$)", "n", name)


def resolve(name, index, defines):
    """Header address of a register name, index for a block array."""
    direct = f"RFL_REG_{name}"
    if direct in defines:
        return defines[direct]
    match = re.match(r"^(PEAK|MEAS|NBR)(\d+|[a-z])_(\w+)$", name)
    if match:
        group, number, field = match.groups()
        if number.isdigit():
            index = int(number)
        names = (f"RFL_REG_{group}_BASE", f"RFL_{group}_STRIDE", f"RFL_{group}_{field}")
        if all(item in defines for item in names):
            return defines[names[0]] + index * defines[names[1]] + defines[names[2]]
    match = re.match(r"^NBIAS(\d+)$", name)
    if match and "RFL_REG_NBIAS_BASE" in defines:
        return defines["RFL_REG_NBIAS_BASE"] + 4 * int(match.group(1))
    match = re.match(r"^(PD|ATT)_(\w+)$", name)
    if match:
        base = f"RFL_REG_{match.group(1)}_BASE"
        field = f"RFL_PD_{match.group(2)}"
        if base in defines and field in defines:
            return defines[base] + defines[field]
    return None


FIELD_TOKEN = re.compile(r"(?:^|(?<=[\s,(]))([A-Z][A-Z0-9_]*) \((?:bit )?(\d+)(?::(\d+))?")


def check_fields(key, function, defines, errors):
    fields = FIELD_TOKEN.findall(function)
    checked = 0
    for field, high, low in fields:
        if (key, field) in FIELD_ALONE:
            continue
        prefix = FIELD_PREFIX.get(key)
        if prefix is None:
            errors.append(f"{key}: field {field} has no header prefix in this script")
            continue
        header_field = FIELD_ALIAS.get(field, field)
        lsb = int(low) if low else int(high)
        single = f"{prefix}{header_field}"
        ranged = f"{prefix}{header_field}_LSB"
        name = ranged if low else single
        if name not in defines:
            errors.append(f"{key}: field {field} at bit {lsb} has no define {name}")
        elif defines[name] != lsb:
            errors.append(f"{key}: {name} is {defines[name]}, the specification gives {lsb}")
        checked += 1
    return checked


def check_reset(key, function, field_lsbs, defines, errors):
    define = {"NBIASn": "RFL_NBIAS_RESET"}.get(key, f"RFL_{key}_RESET")
    if define not in defines:
        return 0
    if key in RESET_PROSE:
        print(f"check_reg_header: {key} reset value is given in words, not checked")
        return 0
    match = re.search(r"Reset value (0x[0-9A-Fa-f]+|\d+)", function)
    if match:
        value = int(match.group(1), 0)
    else:
        match = re.search(r"Reset value: ([^.]*)", function)
        if not match:
            errors.append(f"{key}: reset value of {define} not found in the specification")
            return 0
        value = 0
        for item in match.group(1).split(","):
            parts = item.split()
            if len(parts) != 2 or parts[0] not in field_lsbs:
                errors.append(f"{key}: reset value item '{item.strip()}' not understood")
                return 0
            value |= int(parts[1], 0) << field_lsbs[parts[0]]
    if defines[define] != value:
        errors.append(f"{define} is {defines[define]:#x}, the specification gives {value:#x}")
    return 1


def check_spec(defines):
    errors = []
    registers = 0
    fields = 0
    resets = 0
    for offset_text, name_text, access, function in parse_spec_tables():
        if not re.match(r"^[A-Z]", name_text):
            print(f"check_reg_header: row '{name_text}' at {offset_text} refers to another table")
            continue
        array = re.match(r"^(0x[0-9A-Fa-f]+) \+ (0x[0-9A-Fa-f]+) ([a-z])$", offset_text)
        if array:
            base, stride, letter = int(array.group(1), 16), int(array.group(2), 16), array.group(3)
            group = re.match(r"^([A-Z]+)" + letter + r"_", name_text)
            if not group or group.group(1) not in GROUPS:
                errors.append(f"{name_text}: array row not understood")
                continue
            stride_define = f"RFL_{group.group(1)}_STRIDE"
            if defines.get(stride_define) != stride:
                errors.append(f"{name_text}: stride {stride:#x} differs from {stride_define}")
            entries = [(name_text, base, 0)]
        else:
            names, complete = expand_names(name_text)
            offsets = expand_offsets(offset_text, len(names), complete)
            if len(offsets) != len(names):
                errors.append(f"{name_text}: {len(names)} names for {len(offsets)} offsets")
                continue
            entries = [(name, offset, 0) for name, offset in zip(names, offsets)]
        for name, offset, index in entries:
            address = resolve(name, index, defines)
            if address is None:
                errors.append(f"{name}: no header define gives its address")
            elif address != offset:
                errors.append(f"{name}: header address {address:#x}, specification {offset:#x}")
            registers += 1
        key = register_key(entries[0][0])
        field_lsbs = {
            field: int(low) if low else int(high)
            for field, high, low in FIELD_TOKEN.findall(function)
        }
        fields += check_fields(key, function, defines, errors)
        resets += check_reset(key, function, field_lsbs, defines, errors)
    if errors:
        for error in errors:
            print(f"check_reg_header: {error}")
        fail(f"{len(errors)} differences from {SPEC.name}")
    print(f"check_reg_header: {registers} register addresses, {fields} field positions and "
          f"{resets} reset values agree with {SPEC.name}")


def compile_header():
    compiler = shutil.which("cc") or shutil.which("gcc")
    if compiler is None:
        fail("no C compiler found for the compile check")
    with tempfile.TemporaryDirectory() as work:
        source = pathlib.Path(work) / "use_header.c"
        source.write_text(
            '#include "rfl_regs.h"\n'
            "unsigned rfl_id(void) { return RFL_ID_VALUE + RFL_REG_STATUS; }\n"
        )
        result = subprocess.run(
            [compiler, "-std=c99", "-Wall", "-Werror", "-fsyntax-only", f"-I{HEADER.parent}",
             str(source)],
            capture_output=True,
            text=True,
            check=False,
        )
        if result.returncode != 0:
            fail(f"header does not compile:\n{result.stderr}")


def main():
    print(f"check_reg_header: reading {REGS_VH.relative_to(ROOT)} and {DEFS_VH.relative_to(ROOT)}")
    expected = parse_regs_vh()
    expected.update(parse_status_codes())
    expected.update(parse_group_counts())
    print(f"check_reg_header: reading {HEADER.relative_to(ROOT)}")
    found = parse_header()

    errors = []
    for name, value in expected.items():
        if name not in found:
            errors.append(f"{name} missing from the header")
        elif found[name] != value:
            errors.append(f"{name} is {found[name]:#x} in the header, {value:#x} in the RTL")
    for name in found:
        if name not in expected:
            errors.append(f"{name} is in the header but not in the RTL includes")
    if errors:
        for error in errors:
            print(f"check_reg_header: {error}")
        fail(f"{len(errors)} mismatches")

    print(f"check_reg_header: reading {SPEC.relative_to(ROOT)}")
    check_spec(found)
    compile_header()
    print(f"check_reg_header: PASS, {len(expected)} values agree and the header compiles")


if __name__ == "__main__":
    main()
