#!/usr/bin/env python3
# ============================================================================
# check_layout.py : sign-off verdict of one layout
# ============================================================================
"""Read the reports of one layout and fail on a violation or a gap.

Usage: tools/check_layout.py WORK_HOME NICKNAME WAIVERS

The layout passes only if every net is routed, the router leaves no DRC
violation, every port but the clock has a minimum and a maximum delay, setup
and hold slack are zero or more at every corner, and every pin past its
slew, capacitance or fan-out limit at any corner is waived with a reason in
WAIVERS. A missing report, a missing figure or a line that cannot be read
fails it too.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
LIMIT_KINDS = ("max_slew", "max_capacitance", "max_fanout")
SIGNOFF_KEYS = (
    [f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    + [f"{kind}_violations_{corner}" for corner in CORNERS for kind in LIMIT_KINDS]
    + [f"{kind}_pins" for kind in LIMIT_KINDS]
    + ["signal_nets", "unrouted_nets", "undelayed_ports", "cells", "cell_area_um2"]
)
SIGNOFF_LINE = re.compile(r"^(\w+) (-?\d+(?:\.\d+)?)$")
LIMIT_LINE = re.compile(r"^(\w+)\s+(\w+)\s+(\S+)\s+(-?[\d.]+)\s+(-?[\d.]+)\s+(-?[\d.]+)$")
WAIVER_LINE = re.compile(r"^(\S+)\s+(\S+)\s+(\S+)\s+(\S.*)$")
VIOLATIONS_LINE = re.compile(r"\[INFO DRT-\d+\]\s+Number of violations = (\d+)\.?$")


def fail(problems, text):
    problems.append(text)


def read_signoff(path, problems):
    figures = {}
    if not path.is_file():
        fail(problems, f"missing report {path}")
        return figures
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = SIGNOFF_LINE.match(line.strip())
        if not match or match.group(1) not in SIGNOFF_KEYS:
            fail(problems, f"{path.name}:{number}: unparsed line: {line!r}")
            continue
        figures[match.group(1)] = float(match.group(2))
    for key in SIGNOFF_KEYS:
        if key not in figures:
            fail(problems, f"{path.name}: no figure {key}")
    return figures


# One line per pin and corner: corner, check, pin, limit, value and slack
def read_limits(path, figures, problems):
    violations = []
    if not path.is_file():
        fail(problems, f"missing report {path}")
        return violations
    counts = {(kind, corner): 0 for kind in LIMIT_KINDS for corner in CORNERS}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip():
            continue
        match = LIMIT_LINE.match(line.strip())
        if not match or (match.group(2), match.group(1)) not in counts:
            fail(problems, f"{path.name}:{number}: unparsed line: {line!r}")
            continue
        corner, kind, pin = match.group(1, 2, 3)
        counts[(kind, corner)] += 1
        violations.append((corner, kind, pin, float(match.group(5)), float(match.group(4))))
    for (kind, corner), count in counts.items():
        figure = figures.get(f"{kind}_violations_{corner}")
        if figure is not None and figure != count:
            fail(problems, f"{path.name} lists {count} {kind} violations at {corner}, "
                           f"signoff.rpt counts {figure:g}")
    return violations


# One waiver per line: design nickname, check, pin and reason. A star in the
# first three matches any text, and brackets are plain characters, as in
# the pin names of arrays.
def read_waivers(path, problems):
    waivers = []
    if not path.is_file():
        fail(problems, f"missing waiver file {path}")
        return waivers
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = "" if line.lstrip().startswith("#") else line.strip()
        if not text:
            continue
        match = WAIVER_LINE.match(text)
        if not match or len(match.group(4).split()) < 3:
            fail(problems, f"{path.name}:{number}: a waiver needs a design, a check, a pin and a reason: {line!r}")
            continue
        waivers.append(match.groups())
    return waivers


def matches(pattern, text):
    return re.fullmatch(".*".join(map(re.escape, pattern.split("*"))), text) is not None


def find_waiver(waivers, nickname, kind, pin):
    for design, check, pattern, reason in waivers:
        if matches(design, nickname) and matches(check, kind) and matches(pattern, pin):
            return reason
    return None


# The router writes one marker block per violation into its DRC report, and
# its log ends each pass with the number of violations left.
def read_router(report, log, problems):
    if not report.is_file():
        fail(problems, f"missing report {report}")
        return None
    markers = sum(1 for line in report.read_text().splitlines() if line.startswith("violation type"))
    if not log.is_file():
        fail(problems, f"missing log {log}")
        return None
    counts = [int(match.group(1)) for match in map(VIOLATIONS_LINE.search, log.read_text().splitlines())
              if match]
    if not counts:
        fail(problems, f"{log.name}: no violation count from the router")
        return None
    if counts[-1] != markers:
        fail(problems, f"the router log ends at {counts[-1]} violations, its report holds {markers}")
    return max(counts[-1], markers)


def main():
    if len(sys.argv) != 4:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    work, nickname, waiver_file = Path(sys.argv[1]), sys.argv[2], Path(sys.argv[3])
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    problems = []

    figures = read_signoff(reports / "signoff.rpt", problems)
    limits = read_limits(reports / "signoff_limits.rpt", figures, problems)
    waivers = read_waivers(waiver_file, problems)
    violations = read_router(reports / "5_route_drc.rpt", logs / "5_2_route.log", problems)

    for corner in CORNERS:
        for kind in ("setup", "hold"):
            slack = figures.get(f"{kind}_slack_{corner}")
            if slack is not None and slack < 0:
                fail(problems, f"{kind} slack {slack} ps at corner {corner}")
    if figures.get("unrouted_nets", 0) > 0:
        fail(problems, f"{int(figures['unrouted_nets'])} nets are not routed")
    if figures.get("undelayed_ports", 0) > 0:
        fail(problems, f"{int(figures['undelayed_ports'])} port delays are missing")
    if figures.get("signal_nets") == 0:
        fail(problems, "no signal net was counted")
    if violations:
        fail(problems, f"{violations} DRC violations after routing")
    waived = []
    for corner, kind, pin, value, limit in limits:
        reason = find_waiver(waivers, nickname, kind, pin)
        if reason is None:
            fail(problems, f"{kind} at {corner}: {pin} {value:g} against {limit:g}")
        else:
            waived.append(f"{kind} at {corner}: {pin} {value:g} against {limit:g} ({reason})")

    print(f"layout {nickname}:")
    for key in SIGNOFF_KEYS:
        if key in figures:
            print(f"  {key:30} {figures[key]:g}")
    print(f"  {'drc_violations':30} {violations if violations is not None else 'unknown'}")
    for line in waived:
        print(f"WAIVED: {line}")
    for problem in problems:
        print(f"FAIL: {problem}")
    print("LAYOUT PASSED" if not problems else "LAYOUT FAILED")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
