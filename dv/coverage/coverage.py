#!/usr/bin/env python3
# =============================================================================
# coverage.py : merges the Verilator coverage of a test run and reports it
# =============================================================================
"""Line, branch and cover-point coverage of the Verilator test results."""

import argparse
import collections
import os
import re
import subprocess
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0

# Verilator's decision arms: the arms of an if (with the implicit else of an
# if that has none), the items of a case and the two sides of a ?: operator
BRANCH_ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}

COVER_FILES = ("dv/top/lsh_top_cover.sv", "dv/coverage/lsh_engine_cover.sv",
               "rtl/bf/lsh_bf_checker.sv", "rtl/retry/lsh_retry_checker.sv",
               "rtl/retry/lsh_retry_rebuild_checker.sv", "rtl/sched/lsh_sched_fp_checker.sv", "rtl/sched/lsh_sched_fp_wdrr_checker.sv",
               "rtl/cwbuf/lsh_cwbuf_checker.sv", "rtl/output/lsh_output_checker.sv",
               "rtl/regs/lsh_regs_checker.sv", "rtl/assembler/lsh_assembler_checker.sv")

# cover points that only the control-upset tests reach
UPSET_PREFIX = "c_upset_"

LOW_LIST = 40


class CheckError(Exception):
    pass


# =============================================================================
# Inputs
# =============================================================================


def shipped_files(top_list):
    """Files of the top file list, without checkers and macro models."""
    files = []

    def walk(path):
        if not os.path.isfile(path):
            raise CheckError(f"file list not found: {path}")
        with open(path, encoding="utf-8") as handle:
            for raw in handle:
                line = raw.split("//")[0].split("#")[0].strip()
                if not line:
                    continue
                if line.startswith("-f "):
                    walk(line[3:].strip())
                elif line.startswith("-") or line.startswith("+"):
                    continue
                elif line.endswith("_checker.sv") or line.startswith("rtl/macros/"):
                    continue
                else:
                    files.append(os.path.normpath(line))

    walk(top_list)
    return sorted(set(files))


def listed_failing(known):
    """Tests that the known-issues list names as failing."""
    if not known:
        return set()
    if not os.path.isfile(known):
        raise CheckError(f"known-issues list not found: {known}")
    names = set()
    with open(known, encoding="utf-8") as handle:
        for line in handle:
            match = re.match(r"^([a-z][a-z0-9_]*):", line)
            if match and match.group(1) not in ("weakness", "feature", "target"):
                names.add(match.group(1))
    return names


def data_files(results, failing):
    missing = []
    found = []
    for result in results:
        test = os.path.basename(result).rsplit(".", 1)[0]
        if not os.path.isfile(result):
            missing.append(f"{result}: no result, the test was not run")
        elif os.path.isfile(result + ".dat"):
            found.append(result + ".dat")
        elif test in failing and open(result, encoding="utf-8").read().strip() == "fail":
            # A listed failing test that stops at its first error writes no data
            print(f"coverage: no data from {test}, a failing test of the known-issues list")
        else:
            missing.append(f"{result}: no coverage data file {result}.dat")
    if not results:
        missing.append("no Verilator test results were named")
    if missing:
        raise CheckError("\n".join(missing))
    return found


def run_tool(command):
    done = subprocess.run(command, capture_output=True, text=True, check=False)
    if done.returncode != 0:
        raise CheckError(f"{' '.join(command[:2])} failed:\n{done.stdout}{done.stderr}")


def merge(dats, work_dir):
    merged = os.path.join(work_dir, "merged.dat")
    info = os.path.join(work_dir, "merged.info")
    list_file = os.path.join(work_dir, "inputs.txt")
    with open(list_file, "w", encoding="utf-8") as handle:
        handle.write("\n".join(dats) + "\n")
    run_tool(["verilator_coverage", "--write", merged] + dats)
    run_tool(["verilator_coverage", "--write-info", info, merged])
    return merged, info


def read_points(merged):
    """Every point of the merged data file as a dict of its key fields."""
    points = []
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    with open(merged, encoding="latin-1") as handle:
        for raw in handle:
            raw = raw.rstrip("\n")
            if not raw.startswith("C "):
                continue
            match = pattern.match(raw)
            if not match:
                raise CheckError(f"unparsed line in {merged}: {raw[:80]}")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        raise CheckError(f"no coverage points in {merged}")
    return points


def read_lines(info):
    """Line hits per file from the lcov file."""
    lines = collections.defaultdict(dict)
    current = None
    with open(info, encoding="utf-8") as handle:
        for raw in handle:
            raw = raw.strip()
            if raw.startswith("SF:"):
                current = os.path.normpath(raw[3:])
            elif raw.startswith("DA:") and current:
                number, count = raw[3:].split(",")[:2]
                lines[current][int(number)] = max(lines[current].get(int(number), 0), int(count))
    return lines


def read_branches(points):
    """Branch arms per file, keyed by line, column and arm, over all instances."""
    branches = collections.defaultdict(dict)
    for point in points:
        if point.get("t") not in ("line", "branch") or point.get("o") not in BRANCH_ARMS:
            continue
        path = os.path.normpath(point["f"])
        key = (int(point["l"]), int(point.get("n", 0)), point["o"])
        branches[path][key] = branches[path].get(key, 0) + point["count"]
    return branches


def read_exclusions(path):
    rules = []
    pattern = re.compile(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$")
    with open(path, encoding="utf-8") as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.strip()
            if not line or line.startswith("#"):
                continue
            match = pattern.match(line)
            if not match:
                raise CheckError(f"{path}:{number}: unparsed exclusion: {line}")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            rules.append((os.path.normpath(match.group(1)), first, last, match.group(4)))
    return rules


# =============================================================================
# Report
# =============================================================================


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def report_code(files, lines, branches, rules):
    errors = []

    print("Exclusions")
    print(f"  {'file:lines':44s} {'lines':>6s} {'branches':>9s}  reason")
    for path, first, last, reason in rules:
        if path not in files:
            errors.append(f"exclusion names a file that is not shipped: {path}")
            continue
        line_hits = [n for n in lines.get(path, {}) if first <= n <= last]
        arm_hits = [k for k in branches.get(path, {}) if first <= k[0] <= last]
        for number in line_hits:
            del lines[path][number]
        for key in arm_hits:
            del branches[path][key]
        where = f"{path}:{first}" + (f"-{last}" if last != first else "")
        print(f"  {where:44s} {len(line_hits):6d} {len(arm_hits):9d}  {reason}")
        if not line_hits and not arm_hits:
            errors.append(f"exclusion removes nothing: {where}")
    if not rules:
        print("  none")
    print()

    rows = []
    for path in files:
        file_lines = lines.get(path, {})
        file_arms = branches.get(path, {})
        rows.append(
            (
                path,
                sum(1 for c in file_lines.values() if c),
                len(file_lines),
                sum(1 for c in file_arms.values() if c),
                len(file_arms),
            )
        )

    line_hit = sum(r[1] for r in rows)
    line_total = sum(r[2] for r in rows)
    arm_hit = sum(r[3] for r in rows)
    arm_total = sum(r[4] for r in rows)
    if line_total == 0 or arm_total == 0:
        errors.append("no line or branch of the shipped RTL was found in the data")

    print("Files, lowest line coverage first")
    print(f"  {'file':40s} {'lines':>15s} {'%':>6s} {'branches':>15s} {'%':>6s}")
    rows.sort(key=lambda r: (percent(r[1], r[2]), percent(r[3], r[4])))
    for path, lh, lt, bh, bt in rows:
        if lt == 0 and bt == 0:
            print(f"  {path:40s} {'no points':>15s}")
            continue
        mark = "  low" if percent(lh, lt) < LINE_TARGET or percent(bh, bt) < BRANCH_TARGET else ""
        print(
            f"  {path:40s} {lh:7d}/{lt:<7d} {percent(lh, lt):6.1f} {bh:7d}/{bt:<7d} "
            f"{percent(bh, bt):6.1f}{mark}"
        )
    print()

    print("Not hit, files below target")
    for path, lh, lt, bh, bt in rows:
        if percent(lh, lt) >= LINE_TARGET and percent(bh, bt) >= BRANCH_TARGET:
            continue
        missed_lines = sorted(n for n, c in lines.get(path, {}).items() if not c)
        missed_arms = sorted({k[0] for k, c in branches.get(path, {}).items() if not c})
        print(f"  {path}")
        print(f"    lines:    {ranges(missed_lines[:LOW_LIST * 4]) or '-'}")
        print(f"    branches: {ranges(missed_arms[:LOW_LIST * 4]) or '-'}")
    print()

    line_pct = percent(line_hit, line_total)
    arm_pct = percent(arm_hit, arm_total)
    print(f"Line coverage:   {line_hit} of {line_total} lines, {line_pct:.1f}% "
          f"(target {LINE_TARGET:.0f}%)")
    print(f"Branch coverage: {arm_hit} of {arm_total} branches, {arm_pct:.1f}% "
          f"(target {BRANCH_TARGET:.0f}%)")
    print()
    if line_pct < LINE_TARGET:
        errors.append(f"line coverage {line_pct:.1f}% is below {LINE_TARGET:.0f}%")
    if arm_pct < BRANCH_TARGET:
        errors.append(f"branch coverage {arm_pct:.1f}% is below {BRANCH_TARGET:.0f}%")
    return errors


def report_cover(points):
    errors = []
    hits = collections.OrderedDict()
    per_file = collections.Counter()
    for point in points:
        path = os.path.normpath(point.get("f", ""))
        if path not in COVER_FILES:
            continue
        if point.get("t") == "user":
            name = point["o"]
        elif point.get("t") == "covergroup":
            name = point["h"]
        else:
            continue
        per_file[path] += 1
        hits[name] = hits.get(name, 0) + point["count"]

    for path in COVER_FILES:
        if not per_file[path]:
            errors.append(f"no cover point of {path} is in the data")

    print("Cover points")
    for name, count in hits.items():
        print(f"  {name:44s} {count:10d}{'' if count else '  MISSED'}")
    missed = [name for name, count in hits.items() if not count]
    print()
    print(f"Cover points: {len(hits) - len(missed)} of {len(hits)} hit")
    upset = [name for name in missed if name.startswith(UPSET_PREFIX)]
    other = [name for name in missed if not name.startswith(UPSET_PREFIX)]
    if other:
        print("  missed: " + ", ".join(other))
    if upset:
        print("  missed, control upsets: " + ", ".join(upset))
    print()
    if missed:
        errors.append(f"{len(missed)} cover points never hit")
    return errors


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work-dir", required=True)
    parser.add_argument("--top-f", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", help="known-issues list, whose failing tests may lack data")
    parser.add_argument("results", nargs="*", help="Verilator result files of make test")
    args = parser.parse_args()

    os.makedirs(args.work_dir, exist_ok=True)
    try:
        files = shipped_files(args.top_f)
        rules = read_exclusions(args.exclusions)
        dats = data_files(args.results, listed_failing(args.known))
        print(f"Merging {len(dats)} coverage data files")
        merged, info = merge(dats, args.work_dir)
        points = read_points(merged)
        lines = read_lines(info)
        branches = read_branches(points)
    except CheckError as error:
        print(f"coverage: {error}")
        print("coverage: FAILED")
        return 1

    print(f"Shipped files: {len(files)}")
    print()
    errors = report_code(files, lines, branches, rules)
    errors += report_cover(points)
    for error in errors:
        print(f"coverage: {error}")
    print("coverage: " + ("FAILED" if errors else "PASSED"))
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
