# ============================================================================
# budget_lib.py : reading the whole-build timing, the SDC and the budgets
# ============================================================================
"""Shared by derive_budgets.py and check_budgets.py.

The whole-build timing is the report of syn/boundary_timing.tcl (make
budgets-timing): one line for every bit of every port of every unit instance,

    port BUILD INSTANCE MODULE DIRECTION BIT ARRIVAL REQUIRED FAR_SIDE..

closed by "end COUNT". Each problem met while reading is appended to a list
that the caller turns into a failure.
"""

import re
from dataclasses import dataclass, field
from pathlib import Path

# Ports that no budget covers: the clock, and the top's reset (a unit's rst
# has the rule "reset" in budgets.tcl).
CLOCK_PORTS = {"clk"}

BUDGET_LINE = re.compile(
    r"^cas_budget\s+(\w+)\s+(\w+)\s+(input|output)\s+(\{[^}]*\}|\S+)\s+(-?\d+(?:\.\d+)?)\s+(\w+)\s*$")


@dataclass
class Bit:
    build: str
    instance: str
    module: str
    direction: str
    bit: str
    arrival: float | None
    required: float | None
    far: list = field(default_factory=list)

    @property
    def port(self):
        return port_of(self.bit)

    def far_units(self):
        """(module, bit) of the other units' port bits on the same net."""
        out = []
        for far in self.far:
            if far.startswith("unit:"):
                _, module, bit = far.split(":", 2)
                out.append((module, bit))
        return out

    def far_tops(self):
        return [far[4:] for far in self.far if far.startswith("top:")]

    def far_glue(self):
        return [far[5:] for far in self.far if far.startswith("glue:")]


def port_of(bit):
    return re.sub(r"\[\d+\]$", "", bit)


def tcl_words(text):
    """Split one line into Tcl words: plain words and {braced} words."""
    words, i = [], 0
    while i < len(text):
        if text[i].isspace():
            i += 1
        elif text[i] == "{":
            depth, j = 1, i + 1
            while j < len(text) and depth:
                depth += {"{": 1, "}": -1}.get(text[j], 0)
                j += 1
            if depth:
                raise ValueError("unbalanced brace")
            words.append(text[i + 1:j - 1])
            i = j
        else:
            j = i
            while j < len(text) and not text[j].isspace():
                j += 1
            words.append(text[i:j])
            i = j
    return words


def read_time(word):
    if word == "none":
        return None
    return float(word)


def read_report(path, problems):
    """The port bits of one whole-build report, or [] with problems."""
    path = Path(path)
    if not path.is_file():
        problems.append(f"missing report {path} (make budgets-timing FLOW_BUILD=...)")
        return []
    bits, count = [], None
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        try:
            words = tcl_words(line)
        except ValueError:
            problems.append(f"{path}:{number}: unparsed line: {line!r}")
            continue
        if words[0] == "end" and len(words) == 2 and words[1].isdigit():
            count = int(words[1])
            continue
        if words[0] != "port" or len(words) < 9 or words[4] not in ("input", "output"):
            problems.append(f"{path}:{number}: unparsed line: {line!r}")
            continue
        try:
            arrival, required = read_time(words[6]), read_time(words[7])
        except ValueError:
            problems.append(f"{path}:{number}: unparsed times: {line!r}")
            continue
        bits.append(Bit(words[1], words[2], words[3], words[4], words[5], arrival, required, words[8:]))
    if count is None:
        problems.append(f"{path}: no end line, the report is cut")
    elif count != len(bits):
        problems.append(f"{path}: {len(bits)} port bits read, the end line counts {count}")
    if not bits:
        problems.append(f"{path}: no port bit")
    return bits


def read_sdc(path, problems):
    """Period, uncertainty, uniform maximum budgets and margin of the SDC."""
    text = Path(path).read_text() if Path(path).is_file() else ""
    if not text:
        problems.append(f"missing SDC {path}")
    values = {}
    for name in ("clock_period", "clock_uncert", "budget_margin"):
        match = re.search(rf"^set\s+{name}\s+(\d+(?:\.\d+)?)\s*$", text, re.M)
        if not match:
            problems.append(f"{path}: no 'set {name} N'")
            continue
        values[name] = float(match.group(1))
    for name in ("input_max", "output_max", "input_min", "output_min"):
        match = re.search(rf"^set\s+{name}\s+\[expr\s+\{{(\d+(?:\.\d+)?)\s*\*\s*\$clock_period\}}\]\s*$",
                          text, re.M)
        if not match:
            problems.append(f"{path}: no 'set {name} [expr {{F * $clock_period}}]'")
            continue
        values[name + "_share"] = float(match.group(1))
    return values


def read_budgets(path, problems):
    """{(build, unit, direction, port or bit): (delay, rule)} of budgets.tcl."""
    path = Path(path)
    budgets = {}
    if not path.is_file():
        problems.append(f"missing budget file {path}")
        return budgets
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.lstrip().startswith("#"):
            continue
        match = BUDGET_LINE.match(line.strip())
        if not match:
            problems.append(f"{path.name}:{number}: unparsed line: {line!r}")
            continue
        build, unit, direction, port, delay, rule = match.groups()
        port = port.strip("{}")
        key = (build, unit, direction, port)
        if key in budgets:
            problems.append(f"{path.name}:{number}: a second budget for {unit} {direction} {port}")
        budgets[key] = (float(delay), rule)
    if not budgets:
        problems.append(f"{path}: no budget")
    return budgets


def budget_of(budgets, build, unit, direction, bit):
    """The budget of one port bit: its own line, or that of its port."""
    for name in (bit, port_of(bit)):
        if (build, unit, direction, name) in budgets:
            return budgets[(build, unit, direction, name)]
    return None
