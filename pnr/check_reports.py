#!/usr/bin/env python3
# =============================================================================
# check_reports.py : pass or fail of each unit's layout
# =============================================================================
"""Read the layout reports of one or more unit folders and fail on any miss.

A unit passes when the flow ended without error, every net is routed, the
router's DRC report lists no violation, setup and hold slack are not
negative at the WC and BC corners, and the equivalence run ended with exit
status 0. A missing file, line or corner is a failure. The count of hold
buffers is a figure only, and is shown as - where a report lacks it.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CORNER_RE = re.compile(
    r"^corner (\S+) setup_wns (\S+) setup_tns (\S+) hold_wns (\S+) hold_tns (\S+)$")
CELLS_RE = re.compile(r"^cells (\d+) macros (\d+) macro_area (\S+) die_area (\S+)$")
HOLD_RE = re.compile(r"^hold_buffers (\d+)$")


class Miss(Exception):
    pass


def read(path):
    if not path.is_file():
        raise Miss(f"missing {path.name}")
    return path.read_text(errors="replace")


def check_unit(folder):
    unit = folder.name
    figures = {"unit": unit}
    misses = []
    reports = folder / "reports" / "asap7" / unit / "base"

    def need(condition, message):
        if not condition:
            misses.append(message)

    def flow_status():
        need(read(folder / "layout.status").strip() == "0", "flow ended with an error")
        figures["seconds"] = int(read(folder / "layout.seconds").strip())

    # The router writes an empty report when it ends clean
    def router_drc():
        drc = read(reports / "5_route_drc.rpt")
        figures["drc"] = len(re.findall(r"^\s*violation type", drc, re.M))
        need(figures["drc"] == 0, f"{figures['drc']} router DRC violations")

    def corners():
        lines = read(reports / "6_corners.rpt").splitlines()
        need("routed 1" in lines, "not every net is routed")
        seen = {}
        for line in lines:
            match = CORNER_RE.match(line)
            if match:
                seen[match.group(1)] = [float(v) for v in match.groups()[1:]]
            match = CELLS_RE.match(line)
            if match:
                figures.update(cells=int(match.group(1)), macros=int(match.group(2)),
                               macro_area=float(match.group(3)), die_area=float(match.group(4)))
            match = HOLD_RE.match(line)
            if match:
                figures["hold"] = int(match.group(1))
        need("cells" in figures, "no cell count in 6_corners.rpt")
        for corner in CORNERS:
            if corner not in seen:
                raise Miss(f"no {corner} corner in 6_corners.rpt")
            setup_wns, setup_tns, hold_wns, hold_tns = seen[corner]
            figures[corner] = seen[corner]
            need(setup_wns >= 0 and setup_tns >= 0, f"{corner} setup slack {setup_wns} ps")
            need(hold_wns >= 0 and hold_tns >= 0, f"{corner} hold slack {hold_wns} ps")

    def equivalence():
        result = read(folder / "equiv" / "result").strip()
        match = re.fullmatch(r"equivalence exit (\d+)", result)
        if not match:
            raise Miss(f"equivalence {result}")
        figures["equiv"] = int(match.group(1))
        need(figures["equiv"] == 0, f"equivalence exit {figures['equiv']}")

    for step in (flow_status, router_drc, corners, equivalence):
        try:
            step()
        except Miss as miss:
            misses.append(str(miss))
    return figures, misses


def slack(figures, corner, index):
    return f"{figures[corner][index]:.1f}" if corner in figures else "-"


def main():
    folders = [Path(arg) for arg in sys.argv[1:]]
    if not folders:
        print("check_reports: no unit folder given")
        return 1
    failed = 0
    print(f"{'unit':<18}{'cells':>8}{'macros':>7}{'die um2':>10}{'WC setup':>18}{'WC hold':>16}"
          f"{'BC setup':>18}{'BC hold':>16}{'hold bufs':>10}{'drc':>5}{'eq':>4}{'s':>7}  result")
    for folder in folders:
        figures, misses = check_unit(folder)
        columns = [f"{figures['unit']:<18}", f"{figures.get('cells', '-'):>8}",
                   f"{figures.get('macros', '-'):>7}",
                   f"{figures['die_area']:>10.0f}" if "die_area" in figures else f"{'-':>10}"]
        for corner in CORNERS:
            columns.append(f"{slack(figures, corner, 0) + ' / ' + slack(figures, corner, 1):>18}")
            columns.append(f"{slack(figures, corner, 2) + ' / ' + slack(figures, corner, 3):>16}")
        columns += [f"{figures.get('hold', '-'):>10}", f"{figures.get('drc', '-'):>5}",
                    f"{figures.get('equiv', '-'):>4}",
                    f"{figures.get('seconds', '-'):>7}"]
        print("".join(columns) + ("  pass" if not misses else "  FAIL: " + "; ".join(misses)))
        failed += bool(misses)
    print(f"{len(folders) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
