#!/usr/bin/env python3
"""Prove a surviving mutant equivalent to the original design.

  mutant_equiv.py ID [--table PATH] [--top MODULE] [--with FILE,...]
                  [--mask OUTPUT=STROBE,...] [--quiet-after-srst INPUT,...]
                  [--quiet-until INPUT=EVENT,...] [--induct REGISTER[=EVENT],...]
                  [--solver NAME] [--undef-zero]

The row ID of the mutant table is applied to a copy of the unit's RTL. Yosys
builds a miter of the unit's top module from the original and the mutated
copy, and SymbiYosys proves with PDR that the outputs of the two never differ
once a reset has been applied in the first cycle. With --top the miter is
built of that module of the unit instead, with every input of it free, and
--mask compares each named output only while its strobe output is high, for a
field that every reader qualifies with its strobe. --with reads further files
(a proof harness that joins a module to its reader) with the unit's list, so
that --top can name the harness. Both copies start from the same arbitrary
power-up state. The soft reset and every other input stay free, except that
the inputs named by --quiet-after-srst are assumed to be zero in every cycle
that follows a cycle with the soft reset, as the unit's neighbours guarantee.
Each INPUT of --quiet-until is assumed zero from a hardware reset until EVENT
has been high in an earlier cycle, for an input that the parent raises only
after that event. With --undef-zero an undefined constant of the netlist,
such as a read beyond the end of an array, is zero in both copies.

With --induct the proof is by k-induction instead of PDR, strengthened by
asserting every register of one copy equal to its twin. Each named REGISTER,
whose reset the mutant changes, is asserted equal only outside a hardware reset
once the --quiet-until EVENT has been seen. When EVENT is no --quiet-until
event but a one-bit register of the unit, REGISTER is asserted equal only
while that register of the original copy is high, for a register that is read
only then. A REGISTER given without an EVENT
gets no assertion at all, for a register that the mutant sets apart from its
twin between the reads of its reader. The induction, ten cycles deep, must
then show from the cycles before each read that the reader loads equal
values. A REGISTER may hold the wildcards * and [...] and must match at least
one register. A false assertion fails the proof as a difference at an output
does.

--solver names the SMT solver of the induction, yices unless given.
bitwuzla proves the NCO rows of the ingress, multipliers included, in
minutes, where yices ran out of the time limit on m32. It works on words,
so with it --undef-zero ties the undefined constants to zero without first
mapping the netlist to gates. smtbmc reads a part-select beyond the end of
its word as zero, as the gates would after setundef.

The result is PASS only on a full unbounded proof. A failed, undecided or
timed-out proof (1,200 s), a missing tool or an unhandled storage cell is FAIL.
"""
import fnmatch
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
PROOFS = os.path.join(ROOT, "dv", "mutants", "proofs")
WORK = os.path.join(ROOT, os.environ.get("BUILD", "build"), "mutant_equiv")
# A proof may take several minutes on a loaded machine; a time-out fails it
TIMEOUT = 1200
# k-induction depth of a proof whose register pairs are asserted equal
INDUCT_DEPTH = 10

# Units whose files live in another unit's folder: file list and top module
UNITS = {"pdcch": ("rtl/chest/rfl_chest_pdcch.f", "rfl_chest_pdcch")}


def say(text):
    print(f"mutant_equiv: {text}", flush=True)


def find_row(ident, table):
    with open(table) as f:
        for text in f.read().splitlines()[1:]:
            fields = text.split("\t")
            if fields and fields[0] == ident:
                return fields
    return None


def apply_mutant(tree, path, number, old, new):
    """Apply the row to the copy the way the mutant run does; False if the line is gone."""
    target = os.path.join(tree, path)
    with open(target) as f:
        lines = f.read().splitlines(keepends=True)
    index = int(number) - 1
    if index >= len(lines) or old not in lines[index]:
        found = [i for i, text in enumerate(lines) if old in text]
        if len(found) != 1:
            return False
        index = found[0]
    lines[index] = lines[index].replace(old, new, 1)
    with open(target, "w") as f:
        f.writelines(lines)
    return True


def run(command, cwd, log):
    """Run a tool; on a time-out stop it with every process it started."""
    with open(log, "w") as f:
        process = subprocess.Popen(command, cwd=cwd, stdout=f, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            return process.wait(timeout=TIMEOUT) == 0
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            raise


def build_side(tree, flist, top, name, output, extra=()):
    files = "".join(f" {path}" for path in extra)
    script = (f"read_slang -Irtl/include -f {flist}{files} --top {top}; "
              f"proc; flatten; memory -nomap; memory_map; opt_clean; "
              f"rename {top} {name}; write_rtlil {output}")
    return run(["yosys", "-q", "-m", "slang", "-p", script], tree,
               os.path.join(os.path.dirname(output), f"{name}.log"))


def mask_outputs(path, masks):
    """Gate each named output of one side with its strobe output."""
    with open(path) as f:
        text = f.read()
    for output, strobe in masks:
        match = re.search(rf"  wire width (\d+) output (\d+) \\{output}\n", text)
        if not match:
            raise RuntimeError(f"no output {output} to mask")
        width = int(match.group(1))
        raw = f"\\{output}_unmasked"
        text = re.sub(rf"\\{output}(?=[\s\[]|$)", lambda _: raw, text, flags=re.M)
        text = text.replace(f"  wire width {width} output {match.group(2)} {raw}\n",
                            f"  wire width {width} {raw}\n"
                            f"  wire width {width} output {match.group(2)} \\{output}\n")
        cell = cell_text("$and", f"\\equiv_mask_{output}",
                         {"\\A_SIGNED": "0", "\\A_WIDTH": str(width), "\\B_SIGNED": "0",
                          "\\B_WIDTH": str(width), "\\Y_WIDTH": str(width)},
                         {"\\A": raw, "\\B": "{ " + " ".join([f"\\{strobe}"] * width) + " }",
                          "\\Y": f"\\{output}"})
        position = text.rindex("\nend")
        text = text[:position] + "\n" + "\n".join(cell) + text[position:]
    with open(path, "w") as f:
        f.write(text)


def parse_cells(lines):
    """Split the miter module into plain lines and cells (type, name, parameters, connections)."""
    items = []
    cell = None
    for text in lines:
        match = re.match(r"  cell (\S+) (\S+)$", text)
        if match:
            cell = {"type": match.group(1), "name": match.group(2), "params": {}, "conns": {}}
            continue
        if cell is None:
            items.append(text)
            continue
        match = re.match(r"    parameter (\S+) (.+)$", text)
        if match:
            cell["params"][match.group(1)] = match.group(2)
        match = re.match(r"    connect (\S+) (.+)$", text)
        if match:
            cell["conns"][match.group(1)] = match.group(2)
        if text == "  end":
            items.append(cell)
            cell = None
    return items


def cell_text(kind, name, params, conns):
    text = [f"  cell {kind} {name}"]
    text += [f"    parameter {key} {value}" for key, value in params.items()]
    text += [f"    connect {key} {value}" for key, value in conns.items()]
    return text + ["  end"]


def wire_text(name, width, zero=False):
    text = [f"  attribute \\init {width}'{'0' * width}"] if zero else []
    return text + [f"  wire width {width} {name}"]


def held_reset(text):
    """Route a use of the reset input through the first-cycle hold."""
    return re.sub(r"\\in_rst_n(?=\s|$|\s*\[)", r"\\equiv_rst_n", text)


def quiet_after_srst(names, lines):
    """Cells that assume each named input zero in the cycle after a soft reset."""
    widths = input_widths(lines)
    for name in names + ["clk", "srst"]:
        if name not in widths:
            raise RuntimeError(f"no input {name} in the miter")
    wires = ["  attribute \\init 1'0", "  wire \\equiv_srst_q"]
    body = cell_text("$dff", "\\equiv_srst_reg", {"\\CLK_POLARITY": "1'1", "\\WIDTH": "1"},
                     {"\\CLK": "\\in_clk", "\\D": "\\in_srst", "\\Q": "\\equiv_srst_q"})
    for name in names:
        any_set, quiet = f"\\equiv_{name}_set", f"\\equiv_{name}_quiet"
        wires += [f"  wire {any_set}", f"  wire {quiet}"]
        body += cell_text("$reduce_or", any_set + "_or", {"\\A_SIGNED": "0", "\\A_WIDTH": str(widths[name]),
                                                          "\\Y_WIDTH": "1"},
                          {"\\A": f"\\in_{name}", "\\Y": any_set})
        body += cell_text("$logic_not", quiet + "_not", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\Y_WIDTH": "1"},
                          {"\\A": any_set, "\\Y": quiet})
        body += cell_text("$assume", quiet + "_after_srst", {}, {"\\A": quiet, "\\EN": "\\equiv_srst_q"})
    return wires, body


def input_widths(lines):
    widths = {}
    for text in lines:
        match = re.match(r"  wire width (\d+) input \d+ \\in_(\S+)$", text)
        if match:
            widths[match.group(2)] = int(match.group(1))
        match = re.match(r"  wire input \d+ \\in_(\S+)$", text)
        if match:
            widths[match.group(1)] = 1
    return widths


def quiet_until(pairs, lines):
    """Cells that assume each input zero from a hardware reset until its event has been high."""
    widths = input_widths(lines)
    wires = []
    body = []
    events = set()
    for name, event in pairs:
        for port in (name, event):
            if port not in widths:
                raise RuntimeError(f"no input {port} in the miter")
        seen, held, following = f"\\equiv_{event}_seen", f"\\equiv_{event}_held", f"\\equiv_{event}_next"
        any_set, quiet, allowed = f"\\equiv_{name}_until_set", f"\\equiv_{name}_until_quiet", \
            f"\\equiv_{name}_until_ok"
        if event not in events:
            events.add(event)
            wires += wire_text(seen, 1, zero=True) + wire_text(held, 1) + wire_text(following, 1)

            # Forget the event in every cycle of a hardware reset
            body += cell_text("$or", held + "_or", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                    "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                              {"\\A": seen, "\\B": f"\\in_{event}", "\\Y": held})
            body += cell_text("$and", following + "_and", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                           "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                              {"\\A": held, "\\B": "\\equiv_rst_n", "\\Y": following})
            body += cell_text("$dff", seen + "_reg", {"\\CLK_POLARITY": "1'1", "\\WIDTH": "1"},
                              {"\\CLK": "\\in_clk", "\\D": following, "\\Q": seen})
        wires += wire_text(any_set, 1) + wire_text(quiet, 1) + wire_text(allowed, 1)
        body += cell_text("$reduce_or", any_set + "_or", {"\\A_SIGNED": "0", "\\A_WIDTH": str(widths[name]),
                                                          "\\Y_WIDTH": "1"},
                          {"\\A": f"\\in_{name}", "\\Y": any_set})
        body += cell_text("$logic_not", quiet + "_not", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\Y_WIDTH": "1"},
                          {"\\A": any_set, "\\Y": quiet})
        body += cell_text("$or", allowed + "_or", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                   "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                          {"\\A": quiet, "\\B": seen, "\\Y": allowed})
        body += cell_text("$assume", allowed + "_assume", {}, {"\\A": allowed, "\\EN": "1'1"})
    return wires, body


def register_lemmas(cells, lemmas, events):
    """Cells that assert every register pair of the two copies equal after the first cycle.

    A register named in lemmas is asserted equal only outside a hardware
    reset and once its event has been seen (the flag of --quiet-until), or,
    when its event is a register, only while that register of the original
    copy is high, or not at all when its event is None.
    """
    registers = {}
    for cell in cells:
        if cell["type"] in ("$dff", "$aldff"):
            registers[cell["conns"]["\\Q"]] = int(cell["params"]["\\WIDTH"])
    for event in set(lemmas.values()) - set(events) - {None}:
        if registers.get(f"\\gold.{event}") != 1:
            raise RuntimeError(f"{event} is no --quiet-until event and no one-bit register")
    wires = []
    body = []
    pairs = 0
    used = set()
    for q_text, width in registers.items():
        if not re.match(r"\\gold\.\S+$", q_text):
            continue
        partner = q_text.replace("\\gold.", "\\gate.", 1)
        if registers.get(partner) != width:
            continue
        name = q_text[len("\\gold."):]
        rule = next((pattern for pattern in lemmas if fnmatch.fnmatchcase(name, pattern)), None)
        used.add(rule)
        if rule is not None and lemmas[rule] is None:
            continue
        same, enable = f"\\equiv_lemma_{pairs}", "\\equiv_later"
        wires += wire_text(same, 1)
        body += cell_text("$eq", same + "_eq", {"\\A_SIGNED": "0", "\\A_WIDTH": str(width), "\\B_SIGNED": "0",
                                                "\\B_WIDTH": str(width), "\\Y_WIDTH": "1"},
                          {"\\A": q_text, "\\B": partner, "\\Y": same})
        if rule is not None:
            event = lemmas[rule]
            flag = f"\\equiv_{event}_seen" if event in events else f"\\gold.{event}"
            enable = same + "_enable"
            wires += wire_text(enable, 1)
            body += cell_text("$and", enable + "_and", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                        "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                              {"\\A": flag, "\\B": "\\equiv_rst_n", "\\Y": enable})
        body += cell_text("$assert", same + "_assert", {}, {"\\A": same, "\\EN": enable})
        pairs += 1
    missing = sorted(set(lemmas) - used)
    if missing:
        raise RuntimeError(f"no register {', '.join(missing)} in the miter")
    return wires, body


def constrain_miter(source, target, quiet=(), until=(), lemmas=None):
    """Rewrite the miter so that both sides share their power-up state and see a reset first.

    Every flip-flop keeps a zero-initialized raw register. The value seen in the
    first cycle comes from a mux: a free start value shared by the two copies of
    a register without reset, or the reset value for a register with an
    asynchronous load, which is asserted to be active in that cycle. The raw
    initial value is therefore never observed, and nothing is assumed.
    """
    with open(source) as f:
        lines = f.read().splitlines()
    start = lines.index("module \\miter")
    end = start + lines[start:].index("end")
    items = parse_cells(lines[start + 1:end])
    cells = [item for item in items if isinstance(item, dict)]

    unknown = sorted({cell["type"] for cell in cells
                      if re.search(r"ff|latch|\$mem|\$anyinit", cell["type"])
                      and cell["type"] not in ("$dff", "$aldff")})
    if unknown:
        raise RuntimeError(f"unhandled storage cells {', '.join(unknown)}")

    # Pair the registers without reset by name
    plain = {cell["conns"]["\\Q"]: cell for cell in cells if cell["type"] == "$dff"}
    start_of = {}
    pairs = 0
    for q_text in plain:
        if "\\gold." in q_text:
            partner = q_text.replace("\\gold.", "\\gate.")
            if partner in plain and plain[partner]["params"]["\\WIDTH"] == plain[q_text]["params"]["\\WIDTH"]:
                start_of[q_text] = start_of[partner] = f"\\equiv_start_{pairs}"
                pairs += 1
    unmatched = len(plain) - 2 * pairs
    for number, q_text in enumerate(q for q in plain if q not in start_of):
        start_of[q_text] = f"\\equiv_alone_{number}"

    # Rewrite every register, declaring the new wires ahead of all cells
    wires = []
    body = []
    made = set()
    loads = 0
    for item in items:
        if not isinstance(item, dict):
            body.append(held_reset(item) if item.startswith("  connect ") else item)
            continue
        conns = {key: held_reset(value) for key, value in item["conns"].items()}
        width = int(item["params"].get("\\WIDTH", "0"))
        if item["type"] == "$dff":
            raw = f"\\equiv_raw_{len(made)}"
            shared = start_of[item["conns"]["\\Q"]]
            made.add(raw)
            wires += wire_text(raw, width, zero=True)
            if shared not in made:
                made.add(shared)
                wires += wire_text(shared, width)
                body += cell_text("$anyseq", shared + "_free", {"\\WIDTH": str(width)}, {"\\Y": shared})
            body += cell_text("$dff", item["name"], item["params"], dict(conns, **{"\\Q": raw}))
            body += cell_text("$mux", raw + "_first", {"\\WIDTH": str(width)},
                              {"\\A": raw, "\\B": shared, "\\S": "\\equiv_init", "\\Y": conns["\\Q"]})
        elif item["type"] == "$aldff":
            raw = f"\\equiv_raw_{len(made)}"
            made.add(raw)
            load, following = raw + "_load", raw + "_next"
            polarity = item["params"]["\\ALOAD_POLARITY"]
            wires += wire_text(raw, width, zero=True)
            wires += wire_text(load, 1)
            wires += wire_text(following, width)
            body += cell_text("$eq", load + "_active", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                       "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                              {"\\A": conns["\\ALOAD"], "\\B": f"1'{polarity}", "\\Y": load})
            body += cell_text("$mux", following + "_mux", {"\\WIDTH": str(width)},
                              {"\\A": conns["\\D"], "\\B": conns["\\AD"], "\\S": load, "\\Y": following})
            body += cell_text("$dff", item["name"], {"\\CLK_POLARITY": item["params"]["\\CLK_POLARITY"],
                                                     "\\WIDTH": str(width)},
                              {"\\CLK": conns["\\CLK"], "\\D": following, "\\Q": raw})
            body += cell_text("$mux", raw + "_out", {"\\WIDTH": str(width)},
                              {"\\A": raw, "\\B": conns["\\AD"], "\\S": load, "\\Y": conns["\\Q"]})
            body += cell_text("$assert", load + "_at_start", {}, {"\\A": load, "\\EN": "\\equiv_init"})
            loads += 1
        else:
            body += cell_text(item["type"], item["name"], item["params"], conns)

    # Reset held in the first cycle and outputs compared after it
    wires += [
        "  wire \\equiv_init",
        "  wire \\equiv_later",
        "  wire \\equiv_rst_n",
        "  wire \\equiv_match",
    ]
    body += cell_text("$initstate", "\\equiv_initstate", {}, {"\\Y": "\\equiv_init"})
    body += cell_text("$not", "\\equiv_later_not", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\Y_WIDTH": "1"},
                      {"\\A": "\\equiv_init", "\\Y": "\\equiv_later"})
    body += cell_text("$and", "\\equiv_rst_and", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\B_SIGNED": "0",
                                                  "\\B_WIDTH": "1", "\\Y_WIDTH": "1"},
                      {"\\A": "\\in_rst_n", "\\B": "\\equiv_later", "\\Y": "\\equiv_rst_n"})
    body += cell_text("$not", "\\equiv_match_not", {"\\A_SIGNED": "0", "\\A_WIDTH": "1", "\\Y_WIDTH": "1"},
                      {"\\A": "\\trigger", "\\Y": "\\equiv_match"})
    body += cell_text("$assert", "\\equiv_outputs_match", {},
                      {"\\A": "\\equiv_match", "\\EN": "\\equiv_later"})

    if quiet:
        quiet_wires, quiet_body = quiet_after_srst(list(quiet), lines[start + 1:end])
        wires += quiet_wires
        body += quiet_body
    if until:
        until_wires, until_body = quiet_until(list(until), lines[start + 1:end])
        wires += until_wires
        body += until_body
    if lemmas is not None:
        lemma_wires, lemma_body = register_lemmas(cells, lemmas, [e for _, e in until])
        wires += lemma_wires
        body += lemma_body

    lines[start + 1:end] = wires + body
    with open(target, "w") as f:
        f.write("\n".join(lines) + "\n")
    return pairs, unmatched, loads // 2


def prove(workdir, undef_zero=False, induct=False, solver="yices"):
    """Run the proof; return its status word."""
    with open(os.path.join(PROOFS, "equiv.sby")) as f:
        text = f.read()
    if induct:
        text = text.replace("mode prove\n", f"mode prove\ndepth {INDUCT_DEPTH}\n")
        text = re.sub(r"\[engines\]\n.*\n", f"[engines]\nsmtbmc {solver}\n", text)
    if undef_zero:
        gates = "" if induct and solver != "yices" else "techmap\n"
        text = text.replace("hierarchy -top miter\n", f"hierarchy -top miter\n{gates}setundef -zero\n")
    with open(os.path.join(workdir, "equiv.sby"), "w") as f:
        f.write(text)
    try:
        run(["sby", "-f", "equiv.sby"], workdir, os.path.join(workdir, "sby.log"))
    except subprocess.TimeoutExpired:
        return "TIMEOUT"
    status = os.path.join(workdir, "equiv", "status")
    if not os.path.exists(status):
        return "MISSING"
    with open(status) as f:
        words = f.read().split()
    return words[0] if words else "ERROR"


def main():
    args = sys.argv[1:]
    table = TABLE
    quiet = []
    undef_zero = "--undef-zero" in args
    if undef_zero:
        args.remove("--undef-zero")
    if "--quiet-after-srst" in args:
        position = args.index("--quiet-after-srst")
        quiet = args[position + 1].split(",")
        del args[position:position + 2]
    until = []
    if "--quiet-until" in args:
        position = args.index("--quiet-until")
        until = [tuple(item.split("=")) for item in args[position + 1].split(",")]
        del args[position:position + 2]
    lemmas = None
    if "--induct" in args:
        position = args.index("--induct")
        lemmas = {}
        for item in filter(None, args[position + 1].split(",")):
            name, _, event = item.partition("=")
            lemmas[name] = event or None
        del args[position:position + 2]
    solver = "yices"
    if "--solver" in args:
        position = args.index("--solver")
        solver = args[position + 1]
        del args[position:position + 2]
    extra = []
    if "--with" in args:
        position = args.index("--with")
        extra = [os.path.join(ROOT, path) for path in args[position + 1].split(",")]
        del args[position:position + 2]
    masks = []
    if "--mask" in args:
        position = args.index("--mask")
        masks = [tuple(item.split("=")) for item in args[position + 1].split(",")]
        del args[position:position + 2]
    module = None
    if "--top" in args:
        position = args.index("--top")
        module = args[position + 1]
        del args[position:position + 2]
    if "--table" in args:
        position = args.index("--table")
        table = os.path.abspath(args[position + 1])
        del args[position:position + 2]
    if len(args) != 1:
        print(__doc__)
        return 2
    ident = args[0]

    row = find_row(ident, table)
    if row is None or len(row) < 6:
        say(f"{ident} FAIL (no such row)")
        return 1
    _, unit, path, number, old, new = row[:6]
    flist, top = UNITS.get(unit, (f"rtl/{unit}/rfl_{unit}.f", f"rfl_{unit}"))
    top = module or top
    tools = ["yosys", "sby", "yosys-abc"]
    if lemmas is not None:
        tools.append("yices-smt2" if solver == "yices" else solver)
    for tool in tools:
        if shutil.which(tool) is None:
            say(f"{ident} FAIL ({tool} not found)")
            return 1

    # Copy the unit's sources twice and mutate one
    workdir = os.path.join(WORK, ident)
    shutil.rmtree(workdir, ignore_errors=True)
    os.makedirs(workdir)
    for side in ("gold", "gate"):
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(workdir, side, "rtl"))
    if not apply_mutant(os.path.join(workdir, "gate"), path, number, old, new):
        say(f"{ident} FAIL (line gone)")
        return 1
    say(f"{ident}: {path}:{number} '{old}' -> '{new}' in {top}")

    started = time.monotonic()

    # Build both sides and the miter
    for side in ("gold", "gate"):
        if not build_side(os.path.join(workdir, side), flist, top, side,
                          os.path.join(workdir, f"{side}.il"), extra):
            say(f"{ident} FAIL (Yosys could not build the {side} side, see {side}.log)")
            return 1
        try:
            mask_outputs(os.path.join(workdir, f"{side}.il"), masks)
        except RuntimeError as error:
            say(f"{ident} FAIL ({error})")
            return 1
    script = ("read_rtlil gold.il; read_rtlil gate.il; "
              "miter -equiv -flatten -make_outputs gold gate miter; "
              "hierarchy -top miter; write_rtlil miter_raw.il")
    if not run(["yosys", "-q", "-p", script], workdir, os.path.join(workdir, "miter.log")):
        say(f"{ident} FAIL (Yosys could not build the miter, see miter.log)")
        return 1
    try:
        pairs, unmatched, resets = constrain_miter(os.path.join(workdir, "miter_raw.il"),
                                                   os.path.join(workdir, "miter.il"), quiet, until, lemmas)
    except (RuntimeError, ValueError, KeyError) as error:
        say(f"{ident} FAIL ({error})")
        return 1
    say(f"{ident}: {resets} registers reset in the first cycle, {pairs} without reset "
        f"start equal, {unmatched} start independently")
    if quiet:
        say(f"{ident}: assumed zero after a soft reset: {', '.join(quiet)}")
    for name, event in until:
        say(f"{ident}: {name} assumed zero after a hardware reset until {event}")
    for output, strobe in masks:
        say(f"{ident}: {output} compared only with {strobe}")

    # Prove
    if lemmas is not None:
        say(f"{ident}: every register pair asserted equal, "
            + (", ".join(f"{name} never" if event is None else f"{name} once {event} was seen"
                         if event in [e for _, e in until] else f"{name} while {event} is high"
                         for name, event in lemmas.items()) or "no exception") + f", solved by {solver}")
    result = prove(workdir, undef_zero, lemmas is not None, solver)
    say(f"{ident}: proof {result} after {time.monotonic() - started:.0f} s")
    if result == "PASS":
        say(f"{ident} PASS")
        return 0
    say(f"{ident} FAIL")
    return 1


if __name__ == "__main__":
    sys.exit(main())
