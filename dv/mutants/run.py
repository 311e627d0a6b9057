#!/usr/bin/env python3
# =============================================================================
# run.py : runs each mutant of the table against its test
# =============================================================================
"""Apply each mutant to a copy of the RTL and run its test in the simulator.

Example:
    dv/mutants/run.py --sim verilator --ids 001 004

Any simulator but Verilator needs --build-error-re, the log lines of its
failed builds. The Makefile passes that of the main simulator, as in
make mutant-row-001.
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

# Package of the shared builds, which selects one mutant by +mutant=N
SELECT_PACKAGE = "lsh_mutant_pkg"
SELECT_TEXT = f"""// Written by dv/mutants/run.py for a shared mutant build
package {SELECT_PACKAGE};

  function automatic int unsigned chosen();
    int unsigned number;
    if (!$value$plusargs("mutant=%d", number)) number = 0;
    return number;
  endfunction

  int unsigned active = chosen();

endpackage
"""

# A whole statement that assigns a variable, a continuous assignment, and the
# head of an if or else-if with a begin
STATEMENT_RE = re.compile(r"^[A-Za-z_][\w.]*(\s*\[[^\]]*\])*(\.[\w.]+)?\s*(<=|=)(?!=).*;$")
ASSIGN_RE = re.compile(r"^assign\s+([^=;]+?)\s*=(?!=)\s*(.+);$")
IF_RE = re.compile(r"^((?:end\s+else\s+)?if)\s*\((.+)\)\s*begin$")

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
# Mutated copies
# =============================================================================


def copy_rtl(copy_root):
    if os.path.exists(copy_root):
        shutil.rmtree(copy_root)
    shutil.copytree("rtl", os.path.join(copy_root, "rtl"))


def find_line(row, lines):
    """Index of the drawn line, or None when its text is gone."""
    # A line that moved since the draw is found again by its text, taking the
    # copy nearest to the drawn line number.
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].split("//")[0].strip() != row["old_text"]:
        matches = [index + 1 for index, line in enumerate(lines)
                   if line.split("//")[0].strip() == row["old_text"]]
        if not matches:
            return None
        number = min(matches, key=lambda match: abs(match - number))
    return number - 1


def rewrite(path, change):
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    result = change(lines)
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return result


def apply_mutant(row, copy_root):
    """Copy rtl/ and change the one line. False when the line is gone."""
    copy_rtl(copy_root)

    def change(lines):
        index = find_line(row, lines)
        if index is None:
            return False
        text = lines[index]
        indent = text[:len(text) - len(text.lstrip())]
        lines[index] = indent + row["new_text"] + "\n"
        return True

    return rewrite(os.path.join(copy_root, row["file"]), change)


def guarded_text(row):
    """The old and new text of a row as one line that +mutant=N switches.

    None where the line is not a whole statement, continuous assignment, if
    head or else-if head, so the mutant needs a build of its own.
    """
    old = row["old_text"]
    new = row["new_text"]
    select = f"({SELECT_PACKAGE}::active == {int(row['id'])})"
    old_assign = ASSIGN_RE.match(old)
    new_assign = ASSIGN_RE.match(new)
    if old_assign and new_assign:
        if old_assign.group(1).strip() != new_assign.group(1).strip():
            return None
        return (f"assign {old_assign.group(1).strip()} = {select} ? ({new_assign.group(2)}) "
                f": ({old_assign.group(2)});")
    old_if = IF_RE.match(old)
    new_if = IF_RE.match(new)
    if old_if and new_if and old_if.group(1) == new_if.group(1):
        return (f"{old_if.group(1)} ({select} ? ({new_if.group(2)}) : ({old_if.group(2)})) "
                "begin")
    if STATEMENT_RE.match(old) and STATEMENT_RE.match(new) and not old.startswith("assign"):
        return f"if {select} {new} else {old}"
    return None


def apply_shared(rows, copy_root):
    """Copy rtl/ once with every row switched by +mutant=N.

    Returns the rows placed in the copy, the rows whose line is gone and the
    rows whose line another row holds.
    """
    copy_rtl(copy_root)
    placed = []
    gone = []
    taken = []
    changed = set()
    for row in rows:

        def change(lines, row=row):
            index = find_line(row, lines)
            if index is None:
                return "gone"
            if (row["file"], index) in changed:
                return "taken"
            text = lines[index]
            indent = text[:len(text) - len(text.lstrip())]
            lines[index] = indent + guarded_text(row) + "\n"
            changed.add((row["file"], index))
            return "placed"

        result = rewrite(os.path.join(copy_root, row["file"]), change)
        if result == "placed":
            placed.append(row)
        elif result == "gone":
            gone.append(row)
        else:
            taken.append(row)
    with open(os.path.join(copy_root, "rtl", f"{SELECT_PACKAGE}.sv"), "w",
              encoding="utf-8") as handle:
        handle.write(SELECT_TEXT)
    return placed, gone, taken


# =============================================================================
# Runs
# =============================================================================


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


def classify(results_dir, test, sim, build_errors):
    """killed, survived or error, from the files that make sim leaves."""
    verdict = read_text(os.path.join(results_dir, f"{test}.{sim}")).strip()
    build_log = read_text(os.path.join(results_dir, f"{test}.{sim}.build.log"))
    run_log = read_text(os.path.join(results_dir, f"{test}.{sim}.log"))
    if verdict == "pass":
        return "survived"

    # A compile error is no kill, only a failure of the running test is. A
    # failed Verilator build leaves no run log.
    if re.search(r"^%Error", build_log, re.MULTILINE):
        return "error"
    for pattern in build_errors:
        if re.search(pattern, build_log + run_log, re.MULTILINE):
            return "error"
    if verdict == "fail" and run_log:
        return "killed"
    return "error"


def write_list(test, file_lists, copy_root, first=()):
    flat = list(first) + flatten_list(file_lists[test], copy_root)
    path = os.path.join(copy_root, f"{test}.f")
    with open(path, "w", encoding="utf-8") as handle:
        handle.write("\n".join(flat) + "\n")
    return path


def make_sim(args, test, copy_root, flat_list, extra, log_name):
    """One make sim of a mutated copy, without coverage counters."""
    build_dir = os.path.join(copy_root, "build")
    results = os.path.join(build_dir, "results")
    for suffix in ("", ".log"):
        if os.path.exists(os.path.join(results, f"{test}.{args.sim}{suffix}")):
            os.remove(os.path.join(results, f"{test}.{args.sim}{suffix}"))
    # The image cache is named too, so that a copy's images stay in its own
    # build folder whatever cache the calling make was given
    command = ["make", "-s", "sim", f"T={test}", f"SIM={args.sim}", f"BUILD={build_dir}",
               f"MAIN_SIM_CACHE={os.path.join(build_dir, 'main-cache')}",
               f"{test}_FILES={flat_list}", "VERILATOR_COVERAGE="] + extra
    start = time.monotonic()
    output = run_make(command, args.timeout)
    elapsed = time.monotonic() - start
    if output is None:
        return "timeout", elapsed
    with open(os.path.join(copy_root, log_name), "w", encoding="utf-8") as handle:
        handle.write(output)
    outcome = classify(results, test, args.sim, args.build_error_re)
    log = os.path.join(results, f"{test}.{args.sim}.log")
    if os.path.exists(log):
        shutil.copyfile(log, os.path.join(copy_root, log_name.replace("make", "run")))
    return outcome, elapsed


def run_one(row, args, file_lists):
    copy_root = os.path.join(args.work_dir, row["id"])
    if row["test"] not in file_lists:
        return {row["id"]: ("no test", 0.0)}
    if not apply_mutant(row, copy_root):
        return {row["id"]: ("line gone", 0.0)}
    flat_list = write_list(row["test"], file_lists, copy_root)
    return {row["id"]: make_sim(args, row["test"], copy_root, flat_list, [], "make.log")}


def run_shared(rows, args, file_lists):
    """Rows of one test on one build, each chosen by +mutant=N.

    The build is first run with no mutant chosen and must pass. Otherwise, and
    for every row that cannot be switched, each row gets a build of its own.
    """
    test = rows[0]["test"]
    copy_root = os.path.join(args.work_dir, f"shared_{test}")
    outcomes = {}
    placed, gone, taken = apply_shared(rows, copy_root)
    for row in gone:
        outcomes[row["id"]] = ("line gone", 0.0)
    package = os.path.join(copy_root, "rtl", f"{SELECT_PACKAGE}.sv")
    flat_list = write_list(test, file_lists, copy_root, first=[package])
    baseline, elapsed = make_sim(args, test, copy_root, flat_list, ["PLUSARGS=+mutant=0"],
                                 "make_none.log")
    print(f"shared build of {test}: {len(placed)} mutants, no mutant {baseline}, "
          f"{elapsed:.1f} s", flush=True)
    if baseline != "survived":
        return outcomes, placed + taken
    for row in placed:
        outcomes[row["id"]] = make_sim(args, test, copy_root, flat_list,
                                       [f"PLUSARGS=+mutant={int(row['id'])}",
                                        "VERILATOR_REBUILD="], f"make_{row['id']}.log")
    return outcomes, taken


def run_group(rows, args, file_lists):
    """Every row of one test, on a shared build where the rows allow it."""
    if rows[0]["test"] not in file_lists:
        return {row["id"]: ("no test", 0.0) for row in rows}
    outcomes = {}
    alone = [row for row in rows if guarded_text(row) is None]
    shared = [row for row in rows if guarded_text(row) is not None]
    if args.shared and shared:
        result, failed = run_shared(shared, args, file_lists)
        outcomes.update(result)
        alone += failed
    else:
        alone += shared
    for row in alone:
        outcomes.update(run_one(row, args, file_lists))
    return outcomes


# =============================================================================
# Outcomes
# =============================================================================


def outcome_path(args, identifier):
    return os.path.join(args.work_dir, f"{identifier}.outcome")


def save_outcomes(args, outcomes):
    for identifier, (outcome, elapsed) in outcomes.items():
        with open(outcome_path(args, identifier), "w", encoding="utf-8") as handle:
            handle.write(f"{outcome} {elapsed:.1f}\n")


def load_outcome(args, identifier):
    words = read_text(outcome_path(args, identifier)).split()
    if len(words) != 2:
        return "not run", 0.0
    return words[0], float(words[1])


def report(rows, args):
    """Print every row and the summary. True when no row fails."""
    outcomes = []
    for row in rows:
        outcome, elapsed = load_outcome(args, row["id"])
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
    known = set(args.proved) | set(args.proved_elsewhere)
    if args.known:
        with open(args.known, encoding="utf-8") as handle:
            for line in handle:
                match = re.match(r"^mutant (\d+):", line)
                if match:
                    known.add(match.group(1))
    unexpected = [row["id"] for row, outcome in outcomes
                  if outcome != "killed" and not (outcome == "survived" and row["id"] in known)]
    for row, outcome in outcomes:
        if outcome == "survived" and row["id"] in args.proved_elsewhere:
            print(f"survivor proved by make mutants, proof not run here: {row['id']}")
        elif outcome == "survived" and row["id"] in known:
            print(f"known survivor: {row['id']}")
    if unexpected:
        print("not killed: " + " ".join(unexpected))
    return not unexpected


# =============================================================================
# Main
# =============================================================================


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--sim", required=True, help="simulator name as make sim takes it")
    parser.add_argument("--csv", default="dv/mutants/mutants.csv")
    parser.add_argument("--ids", nargs="*", help="mutant ids, all when left out")
    parser.add_argument("--unit", help="only the mutants of this unit")
    parser.add_argument("--tests", nargs="*", help="only the mutants of these tests")
    parser.add_argument("--work-dir", default="build/mutants")
    parser.add_argument("--build-error-re", action="append", default=[],
                        help="regular expression of a log line of a failed build")
    parser.add_argument("--timeout", type=float, default=900.0, help="seconds per build or run")
    parser.add_argument("--jobs", type=int, default=1, help="tests run at once")
    parser.add_argument("--no-shared", dest="shared", action="store_false",
                        help="a build of its own for every mutant")
    parser.add_argument("--run-only", action="store_true",
                        help="write the outcome files and leave the verdict to --report-only")
    parser.add_argument("--report-only", action="store_true",
                        help="judge the outcome files of an earlier --run-only")
    parser.add_argument("--known", help="known-issues list whose 'mutant NNN:' lines are open survivors")
    parser.add_argument("--proved", nargs="*", default=[],
                        help="survivors proved equivalent by equiv.py in the same run")
    parser.add_argument("--proved-elsewhere", nargs="*", default=[],
                        help="survivors whose equiv.py proofs were not run in this run")
    args = parser.parse_args()

    rows = read_table(args.csv)
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    if args.unit:
        rows = [row for row in rows if row["unit"] == args.unit]
    if args.tests:
        rows = [row for row in rows if row["test"] in args.tests]
    if not rows:
        sys.exit("no mutants selected")
    if args.sim != "verilator" and not args.report_only and not args.build_error_re:
        sys.exit(f"--build-error-re is needed to tell a failed build from a kill in {args.sim}")
    os.makedirs(args.work_dir, exist_ok=True)

    if not args.report_only:
        for row in rows:
            if os.path.exists(outcome_path(args, row["id"])):
                os.remove(outcome_path(args, row["id"]))
        file_lists = test_file_lists()
        groups = {}
        for row in rows:
            groups.setdefault(row["test"], []).append(row)
        with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
            runs = [pool.submit(run_group, group, args, file_lists) for group in groups.values()]
            for future in runs:
                save_outcomes(args, future.result())
        if args.run_only:
            return

    sys.exit(0 if report(rows, args) else 1)


if __name__ == "__main__":
    main()
