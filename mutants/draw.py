#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL faults into the mutant table
# =============================================================================
"""Draws one-line RTL faults into mutants/table.tsv."""

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
TABLE = REPO / "mutants" / "table.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "test", "live"]

CONTROL_NAMES = re.compile(
    r"(state|valid|ready|enable|_en\b|\ben\b|busy|count|stall|flush|req|gnt|grant|hold|"
    r"urgent|lock|halt|pending|done|active|sel\b)", re.IGNORECASE)
ASSIGNMENT = re.compile(r"^(\s*)([\w.\[\]:+\-' ]+?)\s*(<=|=)\s*(.+);\s*(//.*)?$")
CASE_ITEM = re.compile(r"^\s*[\w']+(\s*,\s*[\w']+)*\s*:\s*(begin\b.*)?$")
IF_CONDITION = re.compile(r"\b(if)\s*\((.*)\)\s*(begin)?\s*$")
DECLARATION = re.compile(
    r"(localparam|parameter|typedef|logic|wire|bit|int|input|output|module|for)\b")
# A right-hand side that is already a constant gets no stuck-at fault.
LITERAL = re.compile(r"^(\d+)?'[sS]?[bBdDhH]?[0-9a-fA-F_xXzZ]+;?$|^\d+;?$")
# An enumerated name on the right-hand side takes no plain constant
ENUM_NAME = re.compile(r"^[A-Z][A-Z0-9_]*$")
CONSTANT = re.compile(r"(?<![\w'$])(\d+'[dh])?([0-9][0-9_]*)\b")


# -----------------------------------------------------------------------------
# Fault operators, tried in a fixed order
# -----------------------------------------------------------------------------
def swap_equality(line):
    if "==" in line:
        return line.replace("==", "!=", 1)
    if "!=" in line:
        return line.replace("!=", "==", 1)
    return None


def swap_and_or(line):
    code = code_part(line)
    for old, new in (("&&", "||"), ("||", "&&")):
        if old in code:
            return line.replace(old, new, 1)
    for match in re.finditer(r"(?<![&|<=!])([&|])(?![&|=])", code):
        if outside_brackets(code, match.start()) and in_expression(code, match.start()):
            swapped = "|" if match.group(1) == "&" else "&"
            return line[:match.start()] + swapped + line[match.end():]
    return None


def swap_add_sub(line):
    code = code_part(line)
    for match in re.finditer(r"\s([+\-])\s", code):
        if outside_brackets(code, match.start(1)) and in_expression(code, match.start()):
            sign = "-" if match.group(1) == "+" else "+"
            return line[:match.start(1)] + sign + line[match.end(1):]
    return None


def invert_condition(line):
    match = IF_CONDITION.search(code_part(line))
    if not match:
        return None
    return line[:match.start(2)] + "!(" + match.group(2) + ")" + line[match.end(2):]


def change_constant(line):
    code = code_part(line)
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0 and char.isdigit() and (index == 0 or not (code[index - 1].isalnum()
                                                                   or code[index - 1] in "_$'")):
            match = CONSTANT.match(code, index)
            if not match:
                continue
            prefix, digits = match.group(1) or "", match.group(2)
            if prefix.endswith("h") or code[match.end(2):match.end(2) + 1] == "'":
                continue
            value = int(digits.replace("_", ""))
            new_value = value + 1 if value == 0 else value - 1
            return line[:match.start(2)] + str(new_value) + line[match.end(2):]
    return None


def drop_term(line):
    code = code_part(line)
    equal = code.find("=")
    if equal < 0:
        return None
    match = re.compile(r"\s*(&&|\|\||&|\||\^|\+)\s*[~!]?[\w.]+(\[[^\]]*\])?").search(code, equal + 1)
    if not match:
        return None
    return line[:match.start()] + line[match.end():]


def stuck_at(line, value):
    match = ASSIGNMENT.match(code_part(line))
    right = match.group(4).strip().rstrip(";").strip() if match else ""
    if not match or LITERAL.match(right) or ENUM_NAME.match(right):
        return None
    return line[:match.start(4)] + value + line[match.end(4):]


OPERATORS = [
    ("swap == and !=", swap_equality),
    ("swap & and |", swap_and_or),
    ("swap + and -", swap_add_sub),
    ("invert condition", invert_condition),
    ("constant by one", change_constant),
    ("drop term", drop_term),
    ("stuck-at 0", lambda line: stuck_at(line, "'0")),
    ("stuck-at 1", lambda line: stuck_at(line, "'1")),
]


def code_part(line):
    return line.split("//", 1)[0]


def in_expression(code, position):
    return "=" in code[:position] or code.lstrip().startswith(("if", "end else if", "else if"))


def outside_brackets(code, position):
    return code[:position].count("[") == code[:position].count("]")


def faults(line):
    found = []
    for name, operator in OPERATORS:
        new = operator(line)
        if new is not None and new != line:
            found.append((name, new))
    return found


# -----------------------------------------------------------------------------
# Candidate lines
# -----------------------------------------------------------------------------
def added_lines(commit, relative):
    """Numbers of the lines of the file that were added since the commit."""
    diff = subprocess.run(["git", "diff", "-U0", commit, "--", relative], cwd=REPO,
                          capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def candidates(unit, only=(), since=None):
    control, datapath = [], []
    files = sorted((REPO / "rtl" / unit).glob("*.sv"))
    if only:
        files = [path for path in files if path.relative_to(REPO).as_posix() in only]
    if not files:
        sys.exit(f"error: no RTL files in rtl/{unit}")
    for path in files:
        relative = path.relative_to(REPO).as_posix()
        added = added_lines(since, relative) if since else None
        in_block = False
        depth = 0
        for number, line in enumerate(path.read_text().splitlines(), 1):
            code = code_part(line).strip()
            if re.match(r"always_(ff|comb|latch)\b", code):
                in_block, depth = True, 0
            if in_block:
                depth += len(re.findall(r"\bbegin\b", code)) - len(re.findall(r"\bend\b", code))
            fresh = added is None or number in added
            if not code or "\t" in line or DECLARATION.match(code) or not faults(line) or not fresh:
                if in_block and depth <= 0 and "end" in code:
                    in_block = False
                continue
            entry = (relative, number, line)
            assignment = ASSIGNMENT.match(code)
            if in_block and (IF_CONDITION.search(code) or CASE_ITEM.match(code) or (
                    assignment and CONTROL_NAMES.search(assignment.group(2)))):
                control.append(entry)
            elif assignment or code.startswith("assign "):
                datapath.append(entry)
            if in_block and depth <= 0 and re.search(r"\bend\b", code):
                in_block = False
    return control, datapath


def shuf_draw(entries, count, seed):
    """Draw count entries with shuf, fed a random source made from the seed."""
    if count <= 0 or not entries:
        return []
    with tempfile.TemporaryDirectory() as folder:
        source = Path(folder) / "random"
        with source.open("wb") as handle:
            for block in range(4096):
                handle.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        lines = "\n".join(str(index) for index in range(len(entries))) + "\n"
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input=lines, capture_output=True, text=True, check=True)
    return [entries[int(index)] for index in result.stdout.split()]


# -----------------------------------------------------------------------------
# Table
# -----------------------------------------------------------------------------
def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for raw in TABLE.read_text().splitlines()[1:]:
        if raw.strip():
            rows.append(dict(zip(COLUMNS, raw.split("\t"))))
    return rows


def default_test(unit):
    for raw in (REPO / "dv" / "tests.list").read_text().splitlines():
        fields = raw.split()
        if fields and not fields[0].startswith("#") and len(fields) >= 2:
            if fields[1] == unit or fields[1].startswith(unit + "/"):
                return fields[0]
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="+", help="units under rtl/")
    parser.add_argument("--count", type=int, required=True, help="rows to draw for each unit")
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--test", action="append", default=[],
                        help="UNIT=TEST, the test that must catch the unit's faults")
    parser.add_argument("--file", action="append", default=[],
                        help="draw only from this file (rtl/UNIT/NAME.sv), for new RTL")
    parser.add_argument("--since", metavar="COMMIT",
                        help="draw only from lines added or changed since this commit")
    args = parser.parse_args()

    tests = dict(item.split("=", 1) for item in args.test)
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []

    for unit in args.units:
        test = tests.get(unit) or default_test(unit)
        if not test:
            sys.exit(f"error: no test for unit {unit}; give --test {unit}=NAME")
        control, datapath = candidates(unit, set(args.file), args.since)
        control = [e for e in control if (e[0], str(e[1])) not in taken]
        datapath = [e for e in datapath if (e[0], str(e[1])) not in taken]
        control_count = args.count // 2
        drawn = shuf_draw(control, control_count, f"{args.seed}:{unit}:control")
        drawn += shuf_draw(datapath, args.count - len(drawn), f"{args.seed}:{unit}:datapath")
        # Too few datapath lines: the rest comes from the control lines not drawn
        if len(drawn) < args.count:
            rest = [entry for entry in control if entry not in drawn]
            drawn += shuf_draw(rest, args.count - len(drawn), f"{args.seed}:{unit}:rest")
        if len(drawn) < args.count:
            sys.exit(f"error: unit {unit} has only {len(drawn)} candidate lines")

        choose = random.Random(f"{args.seed}:{unit}")
        for relative, number, line in drawn:
            name, new = choose.choice(faults(line))
            new_rows.append({"id": f"M{next_id:03d}", "unit": unit, "file": relative,
                             "line": str(number), "old": line, "new": new, "test": test,
                             "live": "no"})
            print(f"M{next_id:03d} {unit} {relative}:{number} {name}")
            next_id += 1

    write_header = not TABLE.exists() or not TABLE.read_text().strip()
    with TABLE.open("a") as handle:
        if write_header:
            handle.write("\t".join(COLUMNS) + "\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    print(f"{len(new_rows)} rows added to {TABLE.relative_to(REPO)}")


if __name__ == "__main__":
    main()
