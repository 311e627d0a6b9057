#!/usr/bin/env python3
# =============================================================================
# aig_equiv.py : routed netlist against the RTL as sequential AIGs
# =============================================================================

import argparse
import gzip
import os
import re
import shutil
import subprocess
import sys

PACKAGE_SUFFIX = "_pkg.sv"

# Cells of the kit without logic, left out of the gate model
PHYSICAL_CELLS = ("TAPCELL", "FILLER", "DECAP")


def read_list(path, seen=None):
    """Files of a list, with nested -f lists expanded in place."""
    seen = [] if seen is None else seen
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split("//")[0].split("#")[0].split()
            if not words:
                continue
            if words[0] == "-f":
                read_list(words[1], seen)
            elif words[0] not in seen:
                seen.append(words[0])
    return seen


def write_box(source, folder):
    """A black box with the module header of a macro model."""
    with open(source, encoding="utf-8") as handle:
        text = handle.read()
    match = re.search(r"^module\b.*?^\);", text, re.MULTILINE | re.DOTALL)
    if not match:
        sys.exit(f"aig_equiv.py: no module header in {source}")
    path = os.path.join(folder, os.path.basename(source))
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("(* blackbox *)\n" + match.group(0) + "\nendmodule\n")
    return path


def unpacked_lib(source, folder):
    """A plain copy of a gzip Liberty file, which the reader takes unpacked."""
    if not source.endswith(".gz"):
        return source
    path = os.path.join(folder, os.path.basename(source)[:-3])
    if not os.path.exists(path):
        with gzip.open(source, "rb") as packed, open(path, "wb") as plain:
            shutil.copyfileobj(packed, plain)
    return path


# -----------------------------------------------------------------------------
# Models
# -----------------------------------------------------------------------------

# Both models end alike: the macros are cut out, their inputs becoming
# outputs and their outputs inputs, named by instance and pin. Every flop
# starts at zero, as --same-polarity synthesis keeps each register's
# polarity, and the asynchronous reset is modelled at the clock edge.
def common_tail(top, aiger, macros):
    select = " ".join(f"t:{name}" for name in macros)
    return [
        f"hierarchy -top {top}",
        "flatten",
        "opt_clean",
        f"expose -evert -sep __ {select}" if macros else "",
        "async2sync",
        "techmap",
        "opt -fast -purge",
        "setundef -undriven -zero",
        "setundef -zero",
        "setundef -init -zero",
        "dffunmap",
        "aigmap",
        "opt_clean -purge",
        "stat",
        f"write_aiger -symbols {aiger}",
    ]


def gold_script(args, files, boxes, macros):
    packages = [name for name in files if name.endswith(PACKAGE_SUFFIX)]
    others = [name for name in files if not name.endswith(PACKAGE_SUFFIX)]
    options = []
    for item in args.param:
        options += ["-G", item] if "=" in item else ["-D", item]
    lines = [
        f"read_slang --top {args.top} " + " ".join(options + packages + boxes + others),
        f"hierarchy -top {args.top}",
        "proc",
        "flatten",
        "opt_clean",
        "memory -nomap",
        "memory_map",
        "opt -fast",
    ]
    return lines + common_tail(args.top, os.path.join(args.work, "gold.aig"), macros)


def gate_script(args, cell_libs, macros):
    lines = [f"read_liberty -ignore_miss_func {lib}" for lib in cell_libs]
    lines += [f"read_liberty -lib {lib}" for lib in args.macro_lib]
    # The kit's flops drive QN alone, and a register of the RTL is the
    # complement of the cell's own state, so that state starts at one.
    lines += ["setundef -init -one DFF*QN*"]
    lines += [f"read_verilog {args.netlist}", f"hierarchy -top {args.top}"]
    lines.append("delete " + " ".join(f"t:{cell}*" for cell in PHYSICAL_CELLS))
    return lines + common_tail(args.top, os.path.join(args.work, "gate.aig"), macros)


# -----------------------------------------------------------------------------
# Symbols
# -----------------------------------------------------------------------------

def canonical(name):
    """Symbol without the escapes of the netlist's names."""
    return name.replace("\\", "")


def rewrite_symbols(path):
    """Canonical input and output names in the symbol table of an AIGER file."""
    with open(path, "rb") as handle:
        data = handle.read()
    header_end = data.index(b"\n")
    header = data[:header_end].split()
    if header[0] != b"aig":
        sys.exit(f"aig_equiv.py: {path} is not binary AIGER")
    counts = [int(word) for word in header[1:6]]
    inputs, latches, outputs, ands = counts[1], counts[2], counts[3], counts[4]

    # latch and output lines are text, the AND gates a delta code
    position = header_end + 1
    for _ in range(latches + outputs):
        position = data.index(b"\n", position) + 1
    for _ in range(2 * ands):
        while data[position] & 0x80:
            position += 1
        position += 1

    symbols = {"i": [], "o": []}
    lines = data[position:].split(b"\n")
    kept = []
    for line in lines:
        text = line.decode("utf-8", "replace")
        match = re.match(r"^([ilo])(\d+) (.*)$", text)
        if match and match.group(1) in symbols:
            name = canonical(match.group(3))
            symbols[match.group(1)].append(name)
            kept.append(f"{match.group(1)}{match.group(2)} {name}".encode())
        else:
            kept.append(line)
    with open(path, "wb") as handle:
        handle.write(data[:position] + b"\n".join(kept))
    if len(symbols["i"]) != inputs or len(symbols["o"]) != outputs:
        sys.exit(f"aig_equiv.py: {path} names {len(symbols['i'])} of {inputs} inputs and "
                 f"{len(symbols['o'])} of {outputs} outputs")
    return symbols


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True, help="RTL file list")
    parser.add_argument("--macros", required=True, help="list of macro models")
    parser.add_argument("--param", action="append", default=[],
                        help="top parameter NAME=VALUE, or a define NAME")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--cell-lib", action="append", default=[])
    parser.add_argument("--macro-lib", action="append", default=[])
    parser.add_argument("--work", required=True)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds of the proof")
    args = parser.parse_args()

    os.makedirs(os.path.join(args.work, "boxes"), exist_ok=True)
    os.makedirs(os.path.join(args.work, "libs"), exist_ok=True)
    macro_models = read_list(args.macros)
    macros = [os.path.splitext(os.path.basename(path))[0] for path in macro_models]
    boxes = [write_box(path, os.path.join(args.work, "boxes")) for path in macro_models]
    files = [name for name in read_list(args.list) if name not in macro_models]
    cell_libs = [unpacked_lib(lib, os.path.join(args.work, "libs")) for lib in args.cell_lib]

    # models
    scripts = {
        "gold": gold_script(args, files, boxes, macros),
        "gate": gate_script(args, cell_libs, macros),
    }
    for side, lines in scripts.items():
        script = os.path.join(args.work, f"{side}.ys")
        with open(script, "w", encoding="utf-8") as handle:
            handle.write("\n".join(line for line in lines if line) + "\n")
        log = os.path.join(args.work, f"{side}.log")
        status = subprocess.call(["yosys", "-q", "-l", log, "-s", script],
                                 stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                 env=dict(os.environ, TMPDIR="/tmp"))
        if status != 0:
            print(f"aig_equiv.py: the {side} model failed, see {log}")
            return 1

    # names
    gold = rewrite_symbols(os.path.join(args.work, "gold.aig"))
    gate = rewrite_symbols(os.path.join(args.work, "gate.aig"))
    for kind, label in (("i", "inputs"), ("o", "outputs")):
        only_gold = sorted(set(gold[kind]) - set(gate[kind]))
        only_gate = sorted(set(gate[kind]) - set(gold[kind]))
        if only_gold or only_gate:
            print(f"aig_equiv.py: {label} differ, {len(only_gold)} only in the RTL "
                  f"(first {only_gold[:3]}), {len(only_gate)} only in the netlist "
                  f"(first {only_gate[:3]})")
            return 1

    # proof
    log = os.path.join(args.work, "dsec.log")
    command = f"dsec -T {args.timeout} {args.work}/gold.aig {args.work}/gate.aig"
    with open(log, "w", encoding="utf-8") as handle:
        try:
            subprocess.call(["yosys-abc", "-c", command], stdout=handle,
                            stderr=subprocess.STDOUT, timeout=args.timeout + 300)
        except subprocess.TimeoutExpired:
            print(f"aig_equiv.py: no answer after {args.timeout} s")
            return 2
    with open(log, encoding="utf-8") as handle:
        text = handle.read()
    if "Networks are equivalent" in text:
        print("aig_equiv.py: equivalent")
        return 0
    if "Networks are NOT EQUIVALENT" in text:
        print("aig_equiv.py: not equivalent, see " + log)
        return 1
    print("aig_equiv.py: no answer, see " + log)
    return 2


if __name__ == "__main__":
    sys.exit(main())
