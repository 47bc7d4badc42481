#!/usr/bin/env python3
# ============================================================================
# check_layout.py : sign-off verdict of one layout
# ============================================================================
"""Read the reports of one layout and fail on a violation or a gap.

Usage: tools/check_layout.py WORK_HOME NICKNAME

The layout passes only if every net is routed, the router leaves no DRC
violation, every port but the clock has a minimum and a maximum delay, and
setup and hold slack are zero or more at every corner. A
missing report, a missing figure or a line that cannot be read fails it too.
"""

import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
SIGNOFF_KEYS = (
    [f"{kind}_slack_{corner}" for corner in CORNERS for kind in ("setup", "hold")]
    + ["signal_nets", "unrouted_nets", "undelayed_ports", "cells", "cell_area_um2"]
)
SIGNOFF_LINE = re.compile(r"^(\w+) (-?\d+(?:\.\d+)?)$")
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
    if len(sys.argv) != 3:
        print(__doc__.strip(), file=sys.stderr)
        return 2
    work, nickname = Path(sys.argv[1]), sys.argv[2]
    reports = work / "reports" / "asap7" / nickname / "base"
    logs = work / "logs" / "asap7" / nickname / "base"
    problems = []

    figures = read_signoff(reports / "signoff.rpt", problems)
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

    print(f"layout {nickname}:")
    for key in SIGNOFF_KEYS:
        if key in figures:
            print(f"  {key:16} {figures[key]:g}")
    print(f"  {'drc_violations':16} {violations if violations is not None else 'unknown'}")
    for problem in problems:
        print(f"FAIL: {problem}")
    print("LAYOUT PASSED" if not problems else "LAYOUT FAILED")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
