#!/usr/bin/env python3
# =============================================================================
# draw.py : draws one-line RTL faults into the mutant table
# =============================================================================
"""Draw mutant lines with shuf and append them to mutants.csv.

Example:
    dv/mutants/draw.py --unit common --list rtl/common/common.f \
        --test fifo_dup --count 3 --seed 7 --kind control

A later draw may be limited to lines of one feature with --range, or to
else-if heads with --else-if. A draw across the units leaves out --unit, so
each row takes the folder of its file under rtl/ as its unit, and names the
test of each unit or file with --test UNIT=TEST or --test FILE=TEST.
"""

import argparse
import csv
import os
import random
import re
import subprocess
import sys
import tempfile

HEADER_COMMENT = ("# Deliberate test bugs: each row is a one-line fault that "
                  "dv/mutants/run.py applies to a copy of the RTL, never to "
                  "the source tree.\n")
COLUMNS = ["id", "unit", "control_or_data", "file", "line", "old_text",
           "new_text", "test"]

# =============================================================================
# Candidate lines
# =============================================================================

SKIP_PREFIXES = (
    "//", "/*", "*", "input", "output", "inout", "logic", "wire", "reg",
    "bit ", "int ", "integer", "localparam", "parameter", "typedef", "module",
    "endmodule", "function", "endfunction", "task", "endtask", "import",
    "package", "endpackage", "genvar", "(*", "`", "always", "initial",
    "end", "begin", "else begin", "case", "default: begin", ")", "generate",
)

# An else-if head starts with the end of the branch above it, so the skip of
# "end" must not take it
ELSE_IF_HEAD = re.compile(r"^end\s+else\s+if\s*\(")

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|\?|valid|ready|\ben\b|_en\b|\bren\b|\bwen\b|\bwe\b|state|"
    r"ptr|count|fatal|repair|push|pop|full|empty|sel|agree|fit|bypass|illegal|"
    r"rst_n|seen_")


def read_file_list(path, seen=None):
    """Source files of a file list, nested lists included."""
    seen = seen if seen is not None else set()
    files = []
    with open(path, encoding="utf-8") as handle:
        words = []
        for line in handle:
            words += line.split("//")[0].split("#")[0].split()
    index = 0
    while index < len(words):
        word = words[index]
        if word in ("-f", "-F") and index + 1 < len(words):
            nested = words[index + 1]
            if nested not in seen:
                seen.add(nested)
                files += read_file_list(nested, seen)
            index += 2
            continue
        if not word.startswith(("-", "+")) and word.endswith((".sv", ".v")):
            files.append(word)
        index += 1
    return files


def code_part(text):
    return text.split("//")[0].rstrip()


KEYWORDS = {"if", "else", "begin", "end", "return", "assign", "case", "default",
            "for", "int", "genvar", "logic", "bit"}


def only_parameters(code):
    """A line that reads nothing but parameters is elaboration, not logic."""
    code = re.sub(r":\s*g_\w+", "", code)
    code = re.sub(r"\d+'[bdhBDH][0-9a-fA-F_]+", "", code)
    names = [name for name in re.findall(r"[A-Za-z_]\w*", code) if name not in KEYWORDS]
    return all(name.upper() == name for name in names)


def is_candidate(text):
    code = code_part(text).strip()
    if not code or code.startswith("for (genvar"):
        return False
    if code.startswith(SKIP_PREFIXES) and not ELSE_IF_HEAD.match(code):
        return False
    if only_parameters(code):
        return False
    if re.match(r"^\.\w+\s*\(\s*\w+\s*\),?$", code):
        return False
    if re.match(r"^\w+\s*(#\s*\()?\s*$", code) or re.match(r"^\w+\s+\w+\s*\($", code):
        return False
    return True


def line_kind(text):
    return "control" if CONTROL_WORDS.search(code_part(text)) else "data"


# =============================================================================
# Fault operators
# =============================================================================

def balanced_end(text, start):
    """Index of the parenthesis closing the one at start."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index
    return -1


def expression_span(code):
    """Start and end of the part of a statement that is an expression."""
    match = re.search(r"\bif\s*\(", code)
    if match:
        open_at = match.end() - 1
        close_at = balanced_end(code, open_at)
        if close_at > 0:
            return open_at + 1, close_at
    match = re.search(r"\breturn\b", code)
    if match:
        return match.end(), len(code)
    match = re.search(r"(?<![<>=!])(<=|=)(?!=)", code)
    if match:
        return match.end(), len(code)
    return 0, len(code)


def replace_in_span(code, pattern, replace, span=None):
    start, end = span if span else expression_span(code)
    region = code[start:end]
    new_region, count = re.subn(pattern, replace, region, count=1)
    if count == 0 or new_region == region:
        return None
    return code[:start] + new_region + code[end:]


def invert_condition(code, _lines, _number):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    open_at = match.end() - 1
    close_at = balanced_end(code, open_at)
    if close_at < 0:
        return None
    inner = code[open_at + 1:close_at]
    return code[:open_at + 1] + "!(" + inner + ")" + code[close_at:]


def swap_equality(code, _lines, _number):
    def swap(match):
        return "!=" if match.group(0) == "==" else "=="
    return replace_in_span(code, r"==|!=", swap)


def swap_less(code, _lines, _number):
    swaps = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return replace_in_span(code, r"(?<![<>=!])(<=|>=|<|>)(?![<>=])",
                           lambda match: swaps[match.group(0)])


def constant_by_one(code, _lines, _number):
    def sized(match):
        width, base, digits = match.group(1), match.group(2).lower(), match.group(3)
        radix = {"b": 2, "d": 10, "h": 16}[base]
        value = int(digits.replace("_", ""), radix)
        limit = 1 << int(width)
        value = (value + 1) % limit if value + 1 < limit else value - 1
        text = {"b": format(value, "b"), "d": str(value), "h": format(value, "x")}[base]
        return f"{width}'{base}{text}"

    new = replace_in_span(code, r"(\d+)'([bdhBDH])([0-9a-fA-F_]+)", sized)
    if new:
        return new
    new = replace_in_span(code, r"'([01])\b",
                          lambda match: "'1" if match.group(1) == "0" else "'0")
    if new:
        return new
    return replace_in_span(code, r"(?<![\w'\[:])(\d+)(?![\w'\]:])",
                           lambda match: str(int(match.group(1)) + 1))


def and_or(code, _lines, _number):
    swaps = {"&&": "||", "||": "&&", " & ": " | ", " | ": " & "}
    return replace_in_span(code, r"&&|\|\||\s&\s|\s\|\s",
                           lambda match: swaps[match.group(0)])


def drop_term(code, _lines, _number):
    operand = r"!?[\w\.]+(\[[^\]]*\])?(\([^()]*\))?"
    return replace_in_span(code, r"\s(\+|-|&&|\|\|)\s" + operand + r"(?=[\s;)]|$)", "")


def swap_add_sub(code, _lines, _number):
    return replace_in_span(code, r"\s(\+|-)\s",
                           lambda match: " - " if match.group(1) == "+" else " + ")


def drop_negation(code, _lines, _number):
    return replace_in_span(code, r"!(?!=)\s*", "")


def stuck_enable(code, lines, number):
    """A flop enable forced to 1: an if whose block makes a nonblocking write."""
    match = re.search(r"\bif\s*\(", code)
    if not match or not code.rstrip().endswith("begin"):
        return None
    for later in lines[number:number + 4]:
        if "<=" in code_part(later) and not re.search(r"\bif\s*\(", later):
            open_at = match.end() - 1
            close_at = balanced_end(code, open_at)
            if close_at < 0:
                return None
            return code[:open_at + 1] + "1'b1" + code[close_at:]
    return None


OPERATORS = [
    ("invert_condition", invert_condition),
    ("swap_equality", swap_equality),
    ("swap_less", swap_less),
    ("constant_by_one", constant_by_one),
    ("and_or", and_or),
    ("drop_term", drop_term),
    ("swap_add_sub", swap_add_sub),
    ("drop_negation", drop_negation),
    ("stuck_enable", stuck_enable),
]


def condition_span(code):
    """Start and end of the condition of an if head, or None."""
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    close_at = balanced_end(code, match.end() - 1)
    return (match.end(), close_at) if close_at > 0 else None


def faults_of(lines, number):
    """Every operator's version of line number (1-based) that differs.

    On an if head only faults inside the condition are kept, so a head never
    loses its begin or the branch above it.
    """
    text = lines[number - 1].rstrip("\n")
    code = code_part(text).strip()
    span = condition_span(code)
    results = []
    for name, operator in OPERATORS:
        new = operator(code, lines, number)
        if not new or new == code:
            continue
        if span:
            tail = len(code) - span[1]
            if new[:span[0]] != code[:span[0]] or new[len(new) - tail:] != code[span[1]:]:
                continue
        results.append((name, new))
    return results


# =============================================================================
# Table
# =============================================================================

def read_table(path):
    if not os.path.exists(path):
        return []
    with open(path, encoding="utf-8") as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows))


def append_rows(path, rows):
    new_file = not os.path.exists(path)
    with open(path, "a", encoding="utf-8", newline="") as handle:
        if new_file:
            handle.write(HEADER_COMMENT)
        writer = csv.DictWriter(handle, fieldnames=COLUMNS)
        if new_file:
            writer.writeheader()
        writer.writerows(rows)


def shuf_draw(candidates, count, seed):
    """Draw count entries with shuf, seeded so that the draw repeats."""
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("\n".join(candidates) + "\n")
        name = handle.name
    try:
        command = f"shuf -n {count} --random-source=<(yes {seed}) {name}"
        output = subprocess.run(["bash", "-c", command], check=True,
                                capture_output=True, text=True).stdout
    finally:
        os.unlink(name)
    return [line for line in output.splitlines() if line]


def unit_of(path, unit):
    if unit:
        return unit
    parts = path.split("/")
    return parts[1] if len(parts) > 2 and parts[0] == "rtl" else parts[0]


def test_of(path, unit, tests):
    """The test named for the file, else for its unit, else for every row."""
    for key in (path, unit, ""):
        if key in tests:
            return tests[key]
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--unit", help="unit of every row, else the folder under rtl/")
    parser.add_argument("--list", action="append", required=True,
                        help="file list of the shipped RTL drawn from")
    parser.add_argument("--test", action="append", required=True,
                        help="test that must catch the faults, or UNIT=TEST or FILE=TEST")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--kind", choices=["control", "data", "any"], default="any")
    parser.add_argument("--else-if", action="store_true",
                        help="draw only else-if heads (end else if)")
    parser.add_argument("--exclude", action="append", default=[],
                        help="source file left out of the draw")
    parser.add_argument("--range", action="append", default=[],
                        help="FILE:FIRST-LAST, draw only from these lines of FILE")
    parser.add_argument("--csv", default="dv/mutants/mutants.csv")
    args = parser.parse_args()

    table = read_table(args.csv)
    taken = {(row["file"], row["line"]) for row in table}
    next_id = 1 + max([int(row["id"]) for row in table] or [0])

    files = []
    for file_list in args.list:
        files += [f for f in read_file_list(file_list)
                  if f not in files and f not in args.exclude]

    tests = {}
    for entry in args.test:
        key, _, test = entry.rpartition("=")
        tests[key] = test

    ranges = {}
    for entry in args.range:
        path, span = entry.rsplit(":", 1)
        first, last = (int(value) for value in span.split("-"))
        ranges.setdefault(path, []).append((first, last))

    sources = {}
    candidates = []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            sources[path] = handle.readlines()
        for number, text in enumerate(sources[path], start=1):
            if (path, str(number)) in taken or not is_candidate(text):
                continue
            if ranges and not any(first <= number <= last
                                  for first, last in ranges.get(path, [])):
                continue
            if args.kind != "any" and line_kind(text) != args.kind:
                continue
            if args.else_if and not ELSE_IF_HEAD.match(code_part(text).strip()):
                continue
            if faults_of(sources[path], number):
                candidates.append(f"{path}:{number}")

    # Every candidate needs its test before the draw, so no row is left
    # without one
    untested = sorted({path for path in (entry.rsplit(":", 1)[0] for entry in candidates)
                       if not test_of(path, unit_of(path, args.unit), tests)})
    if untested:
        sys.exit("no test for " + " ".join(untested))

    if len(candidates) < args.count:
        sys.exit(f"only {len(candidates)} candidate lines for {args.count} faults")

    rows = []
    for entry in shuf_draw(candidates, args.count, args.seed):
        path, number = entry.rsplit(":", 1)
        lines = sources[path]
        faults = faults_of(lines, int(number))
        chooser = random.Random(f"{args.seed}:{entry}")
        _, new_text = chooser.choice(faults)
        unit = unit_of(path, args.unit)
        rows.append({
            "id": f"{next_id:03d}",
            "unit": unit,
            "control_or_data": line_kind(lines[int(number) - 1]),
            "file": path,
            "line": number,
            "old_text": code_part(lines[int(number) - 1]).strip(),
            "new_text": new_text,
            "test": test_of(path, unit, tests),
        })
        next_id += 1

    append_rows(args.csv, rows)
    for row in rows:
        print(f"{row['id']} {row['control_or_data']:7} {row['file']}:{row['line']}")
        print(f"    - {row['old_text']}")
        print(f"    + {row['new_text']}")


if __name__ == "__main__":
    main()
