#!/usr/bin/env python3
# =============================================================================
# synth_report.py : slack, cells, flops and macros of a gatesyn netlist
# =============================================================================
"""Print the synthesis figures of one run, and its flops and macros by unit.

The slack and the tool's own cell count come from gatesyn's FLOW-040 note in
the log. Cells, flops and macros are counted again from the netlist; flops
are the instances of Liberty cells with an ff group, macros the instances of
cells that have a LEF footprint in the macro folder. A missing file, a
missing note or a count that disagrees with the note fails the run.
"""

import argparse
import gzip
import re
import sys
from pathlib import Path

RESULT_RE = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([0-9.]+); "
    r"the clock of (\d+) ps is (met with (-?\d+) ps to spare|missed by (\d+) ps)")
INSTANCE_RE = re.compile(r"^\s*([A-Za-z_][A-Za-z0-9_$]*)\s+(\\\S+|[A-Za-z_][A-Za-z0-9_$.\[\]]*)\s*\(")
KEYWORDS = {"module", "input", "output", "inout", "wire", "assign", "reg", "endmodule"}


def fail(message):
    print(f"synth report: FAIL: {message}")
    sys.exit(1)


# -----------------------------------------------------------------------------
# Libraries
# -----------------------------------------------------------------------------

def sequential_cells(lib_paths):
    cells = set()
    for path in lib_paths:
        opener = gzip.open if path.suffix == ".gz" else open
        try:
            with opener(path, "rt", errors="replace") as handle:
                text = handle.read()
        except OSError as error:
            fail(f"cannot read {path}: {error}")
        name = None
        for line in text.splitlines():
            match = re.match(r"\s*cell\s*\(\s*\"?([^\")]+)\"?\s*\)", line)
            if match:
                name = match.group(1)
            elif name and re.match(r"\s*ff\s*\(", line):
                cells.add(name)
    if not cells:
        fail("no flip-flop found in the Liberty files")
    return cells


def macro_footprints(lef_dir, names):
    areas = {}
    for name in names:
        path = lef_dir / f"{name}.lef"
        if not path.is_file():
            fail(f"no LEF footprint for the macro {name} ({path.name})")
        match = re.search(r"^\s*SIZE\s+([0-9.]+)\s+BY\s+([0-9.]+)\s*;",
                          path.read_text(errors="replace"), re.M)
        if not match:
            fail(f"no SIZE in {path.name}")
        areas[name] = float(match.group(1)) * float(match.group(2))
    return areas


# -----------------------------------------------------------------------------
# Netlist
# -----------------------------------------------------------------------------

def read_instances(netlist, top):
    instances = []
    in_top = False
    for line in netlist.read_text(errors="replace").splitlines():
        stripped = line.strip()
        if stripped.startswith("module "):
            in_top = re.match(rf"module\s+{re.escape(top)}\b", stripped) is not None
            continue
        if not in_top:
            continue
        match = INSTANCE_RE.match(line)
        if match and match.group(1) not in KEYWORDS:
            instances.append((match.group(1), match.group(2).lstrip("\\")))
    if not instances:
        fail(f"no instance of module {top} in {netlist}")
    return instances


def unit_of(name, units):
    for unit, prefix in units:
        if name.startswith(prefix + "."):
            return unit
    return "top"


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--log", type=Path, required=True)
    parser.add_argument("--netlist", type=Path, required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--lib", type=Path, action="append", default=[])
    parser.add_argument("--lef-dir", type=Path, required=True)
    parser.add_argument("--macros", nargs="*", default=[])
    parser.add_argument("--unit", action="append", default=[],
                        help="name=prefix of its instance path")
    args = parser.parse_args()

    for path in (args.log, args.netlist):
        if not path.is_file():
            fail(f"missing {path}")

    notes = [m for m in map(RESULT_RE.search, args.log.read_text(errors="replace").splitlines()) if m]
    if not notes:
        fail(f"no FLOW-040 result in {args.log}")
    note = notes[-1]
    tool_cells = int(note.group(1))
    tool_registers = int(note.group(2))
    period = int(note.group(4))
    slack = int(note.group(6)) if note.group(6) is not None else -int(note.group(7))

    flops = sequential_cells(args.lib)
    macros = macro_footprints(args.lef_dir, args.macros)
    units = [tuple(item.split("=", 1)) for item in args.unit]
    order = [unit for unit, _ in units] + ["top"]

    rows = {unit: {"cells": 0, "flops": 0, "macros": 0, "area": 0.0, "kinds": {}} for unit in order}
    for cell, name in read_instances(args.netlist, args.top):
        row = rows[unit_of(name, units)]
        row["cells"] += 1
        if cell in flops:
            row["flops"] += 1
        if cell in macros:
            row["macros"] += 1
            row["area"] += macros[cell]
            row["kinds"][cell] = row["kinds"].get(cell, 0) + 1

    total = {key: sum(rows[u][key] for u in order) for key in ("cells", "flops", "macros", "area")}
    if total["cells"] != tool_cells:
        fail(f"netlist holds {total['cells']} cells, the log says {tool_cells}")
    if total["flops"] != tool_registers:
        fail(f"netlist holds {total['flops']} flops, the log says {tool_registers} registers")

    state = "met" if slack >= 0 else "MISSED"
    print(f"Synthesis of {args.top}, slow corner, layout estimate")
    print(f"  clock period   {period} ps")
    print(f"  worst slack    {slack} ps ({state})")
    print(f"  cells          {total['cells']}")
    print(f"  flops          {total['flops']}")
    print(f"  macros         {total['macros']}, {total['area']:.2f} um^2 of LEF footprint")
    print()
    # Logic cells of a flat netlist carry no instance path, so only the
    # named flops and macros are split by unit
    print(f"  {'unit':<12}{'flops':>9}{'macros':>8}{'area um^2':>13}  macro kinds")
    for unit in order:
        row = rows[unit]
        kinds = ", ".join(f"{count} {kind}" for kind, count in sorted(row["kinds"].items()))
        print(f"  {unit:<12}{row['flops']:>9}{row['macros']:>8}{row['area']:>13.2f}  {kinds}")
    print(f"  {'block':<12}{total['flops']:>9}{total['macros']:>8}{total['area']:>13.2f}")
    if slack < 0:
        sys.exit(1)


if __name__ == "__main__":
    main()
