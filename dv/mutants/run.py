#!/usr/bin/env python3
# =============================================================================
# run.py : runs each mutant of the table against its test
# =============================================================================
"""Apply each mutant to a copy of the RTL and run its test in the simulator.

Example:
    dv/mutants/run.py --sim verilator --ids 001 004
"""

import argparse
import csv
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

# =============================================================================
# Table and test lookup
# =============================================================================


def read_table(path):
    with open(path, encoding="utf-8") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


def test_file_lists():
    """The FILES list of every registered test, from the tests.mk files."""
    lists = {}
    for path in sorted(glob.glob("dv/*/tests.mk")):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"^\s*(\w+)_FILES\s*:?=\s*(\S+)", line)
                if match:
                    lists[match.group(1)] = match.group(2)
    return lists


def flatten_list(path, copy_root, seen=None):
    """Arguments of a file list with nested lists expanded and rtl/ moved."""
    seen = seen if seen is not None else set()
    words = []
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words += line.split("//")[0].split("#")[0].split()
    result = []
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                result += flatten_list(nested, copy_root, seen)
            index += 2
            continue
        if word.startswith("rtl/"):
            word = os.path.join(copy_root, word)
        elif word.startswith("+incdir+rtl/"):
            word = "+incdir+" + os.path.join(copy_root, word[len("+incdir+"):])
        result.append(word)
        index += 1
    return result


# =============================================================================
# One mutant
# =============================================================================


def apply_mutant(row, copy_root):
    """Copy rtl/ and change the one line. False when the line is gone."""
    if os.path.exists(copy_root):
        shutil.rmtree(copy_root)
    shutil.copytree("rtl", os.path.join(copy_root, "rtl"))
    target = os.path.join(copy_root, row["file"])
    with open(target, encoding="utf-8") as handle:
        lines = handle.readlines()
    # A line that moved since the draw is found again by its text, taking the
    # copy nearest to the drawn line number.
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old_text"]:
        matches = [index + 1 for index, line in enumerate(lines)
                   if line.split("//")[0].strip() == row["old_text"]]
        if not matches:
            return False
        number = min(matches, key=lambda match: abs(match - number))
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new_text"] + "\n"
    with open(target, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return True


def run_make(arguments, timeout):
    """Run make in its own process group. None when it timed out."""
    with subprocess.Popen(arguments, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                          text=True, start_new_session=True) as process:
        try:
            output, _ = process.communicate(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.communicate()
            return None
    return output


def read_text(path):
    if not os.path.exists(path):
        return ""
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read()


def classify(results_dir, test, sim):
    """killed, survived or error, from the files that make sim leaves."""
    verdict = read_text(os.path.join(results_dir, f"{test}.{sim}")).strip()
    build_log = read_text(os.path.join(results_dir, f"{test}.{sim}.build.log"))
    run_log = read_text(os.path.join(results_dir, f"{test}.{sim}.log"))
    if verdict == "pass":
        return "survived"
    # A compile error is no kill, only a failure of the running test is.
    if re.search(r"^%Error", build_log, re.MULTILINE):
        return "error"
    if re.search(r"^\S+:\d+(:\d+)?: error:", run_log, re.MULTILINE):
        return "error"
    if verdict == "fail" and run_log:
        return "killed"
    return "error"


def run_one(row, args, file_lists):
    copy_root = os.path.join(args.work_dir, row["id"])
    if row["test"] not in file_lists:
        return "no test", 0.0
    if not apply_mutant(row, copy_root):
        return "line gone", 0.0

    flat = flatten_list(file_lists[row["test"]], copy_root)
    flat_list = os.path.join(copy_root, f"{row['test']}.f")
    with open(flat_list, "w", encoding="utf-8") as handle:
        handle.write("\n".join(flat) + "\n")

    build_dir = os.path.join(copy_root, "build")
    command = ["make", "-s", "sim", f"T={row['test']}", f"SIM={args.sim}",
               f"BUILD={build_dir}", f"{row['test']}_FILES={flat_list}"]
    start = time.monotonic()
    output = run_make(command, args.timeout)
    elapsed = time.monotonic() - start
    if output is None:
        return "timeout", elapsed
    with open(os.path.join(copy_root, "make.log"), "w", encoding="utf-8") as handle:
        handle.write(output)
    return classify(os.path.join(build_dir, "results"), row["test"], args.sim), elapsed


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True, help="simulator name as make sim takes it")
    parser.add_argument("--csv", default="dv/mutants/mutants.csv")
    parser.add_argument("--ids", nargs="*", help="mutant ids, all when left out")
    parser.add_argument("--unit", help="only the mutants of this unit")
    parser.add_argument("--work-dir", default="build/mutants")
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds per mutant")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("--known", help="known-issues list whose 'mutant NNN:' lines are open survivors")
    parser.add_argument("--proved", nargs="*", default=[],
                        help="survivors proved equivalent by equiv.py in the same run")
    args = parser.parse_args()

    rows = read_table(args.csv)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if not rows:
        sys.exit("no mutants selected")

    file_lists = test_file_lists()
    os.makedirs(args.work_dir, exist_ok=True)
    outcomes = []
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        runs = [(row, pool.submit(run_one, row, args, file_lists)) for row in rows]
        for row, future in runs:
            outcome, elapsed = future.result()
            outcomes.append((row, outcome))
            print(f"{row['id']} {row['unit']:12} {row['test']:20} {outcome:9} {elapsed:6.1f} s",
                  flush=True)

    summary = os.path.join(args.work_dir, f"results.{args.sim}.csv")
    with open(summary, "w", encoding="utf-8", newline="") as handle:
        writer = csv.writer(handle)
        writer.writerow(["id", "unit", "test", "outcome"])
        for row, outcome in outcomes:
            writer.writerow([row["id"], row["unit"], row["test"], outcome])

    counts = {}
    for _, outcome in outcomes:
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{count} {outcome}" for outcome, count in sorted(counts.items())))

    # A survivor listed as a known issue is reported, not failed; anything
    # that did not run to a verdict always fails.
    known = set(args.proved)
    if args.known:
        with open(args.known, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"^mutant (\d+):", line)
                if match:
                    known.add(match.group(1))
    unexpected = [row["id"] for row, outcome in outcomes
                  if outcome != "killed" and not (outcome == "survived" and row["id"] in known)]
    for row, outcome in outcomes:
        if outcome == "survived" and row["id"] in known:
            print(f"known survivor: {row['id']}")
    if unexpected:
        print("not killed: " + " ".join(unexpected))
    sys.exit(1 if unexpected else 0)


if __name__ == "__main__":
    main()
