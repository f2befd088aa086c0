#!/usr/bin/env python3
"""Check the C register header against the Verilog register include."""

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

VH_PARAM = re.compile(
    r"^localparam\s+(?:integer|\[(\d+):0\])\s+(\w+)\s*=\s*"
    r"(?:(\d+)'([hdb])([0-9A-Fa-f_]+)|(\d+))\s*;\s*(//.*)?$"
)
H_DEFINE = re.compile(r"^#define\s+(\w+)\s+\(?\s*(0[xX][0-9A-Fa-f]+|\d+)[uU]?\s*\)?\s*$")
H_COMMENT = re.compile(r"^/\*.*\*/$")
GUARD = "RFL_REGS_H"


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

    compile_header()
    print(f"check_reg_header: PASS, {len(expected)} values agree and the header compiles")


if __name__ == "__main__":
    main()
