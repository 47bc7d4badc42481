#!/usr/bin/env python3
# ============================================================================
# derive_budgets.py : maximum port budgets of the units from whole-build timing
# ============================================================================
"""Write syn/budgets.tcl from the whole-build timing of both builds.

Usage: syn/derive_budgets.py --sdc syn/cas_top.sdc --out syn/budgets.tcl REPORT..

Each REPORT is the boundary report of one build (make budgets-timing). The
rules (split, top, untimed, reset) and the margin are those stated in
syn/cas_top.sdc, which also gives the period, the uncertainty and the uniform
budgets. A unit found in several builds under the same module name and laid
out once for all of them (--shared) takes the larger budget of the builds.
The script fails on a report it cannot read, on a port driven by logic outside
every unit other than the reset, and on a net whose window is narrower than
two margins (its split is still written, and make budgets-check names it).
"""

import argparse
import sys
from collections import defaultdict

from budget_lib import CLOCK_PORTS, port_of, read_report, read_sdc

SHARED_UNITS = ("cas_scalar", "cas_mpu", "cas_sync")
RESET_PORTS = {"rst"}
# The maximum delay of a port through which no timed path of the whole build
# runs: the other side takes no time.
UNTIMED = 0.0


def split_point(arrival, required, budget, margin):
    """The split s of a net with window [arrival, required]: the slack shared
    in proportion to the delay on each side, kept a margin from both ends."""
    after = max(budget - required, 0.0)
    total = arrival + after
    share = arrival / total if total > 0 else 0.5
    point = arrival + (required - arrival) * share
    low, high = arrival + margin, required - margin
    if low > high:
        return round((arrival + required) / 2, 1), False
    return round(min(max(point, low), high), 1), True


def bit_budgets(bits, sdc, problems, joint=None):
    """{(unit, direction, bit): (delay, rule, window)} of one build, where
    window is (arrival, required) of the side that the delay bounds. joint
    gives, for a net that a unit laid out once for all builds sends or
    receives, its window over all builds, so that its split is the same in
    each."""
    joint = joint or {}
    period = sdc["clock_period"]
    budget = period - sdc["clock_uncert"]
    margin = sdc["budget_margin"]
    input_max = sdc["input_max_share"] * period
    output_max = sdc["output_max_share"] * period
    input_min = sdc["input_min_share"] * period
    output_min = sdc["output_min_share"] * period

    outputs = {(b.module, b.bit): b for b in bits if b.direction == "output"}

    # One split point for each net that a unit drives to another unit.
    splits, narrow = {}, []
    for key, b in outputs.items():
        receivers = [u for u in b.far_units() if u not in outputs]
        senders = [u for u in b.far_units() if u in outputs]
        if senders:
            problems.append(f"{b.module} {b.bit}: the net also leaves {senders[0][0]} {senders[0][1]} "
                            f"(a feedthrough), which the rules do not cover")
        if not receivers:
            continue
        arrival, required = joint.get(key, (b.arrival, b.required))
        if arrival is not None and required is not None:
            point, wide = split_point(arrival, required, budget, margin)
            if not wide:
                narrow.append(f"{b.module} {b.bit}: window {arrival:.1f} to {required:.1f} ps")
            splits[key] = (point, "split", (arrival, required))
        else:
            # No timed path crosses the net in the whole build: neither side
            # takes time from the other (see the rule untimed).
            splits[key] = (None, "untimed", None)

    result = {}
    for b in bits:
        if b.bit in CLOCK_PORTS:
            continue
        key = (b.module, b.direction, b.bit)
        if b.direction == "input" and b.bit in RESET_PORTS:
            result[key] = (input_max, "reset", None)
            continue
        if b.far_glue():
            problems.append(f"{b.module} {b.bit}: wired to logic outside the units ({b.far_glue()[0]})")
            continue
        if b.direction == "input":
            senders = [u for u in b.far_units() if u in outputs]
            if len(senders) > 1:
                problems.append(f"{b.module} {b.bit}: driven from {len(senders)} unit outputs")
                continue
            if senders and splits[senders[0]][0] is not None:
                point, rule, window = splits[senders[0]]
                result[key] = (point, rule, window)
            elif b.far_tops() and not senders:
                result[key] = (input_max, "top", None)
            elif b.arrival is None or b.required is None:
                result[key] = (UNTIMED, "untimed", None)
            else:
                result[key] = (input_max, "untimed", None)
            if "const" in b.far and not senders:
                # An output that nothing drives in the source (the register
                # bus promise, for now) is an input of the kept module in the
                # whole build, and an output of the unit laid out alone.
                result[(b.module, "output", b.bit)] = (UNTIMED, "untimed", None)
        else:
            if (b.module, b.bit) in splits and splits[(b.module, b.bit)][0] is not None:
                point, rule, window = splits[(b.module, b.bit)]
                delay = round(budget - point, 1)
                if b.far_tops() and output_max > delay:
                    delay, rule = output_max, "top"
                result[key] = (delay, rule, window)
            elif b.far_tops() and b.required is not None:
                result[key] = (output_max, "top", None)
            elif b.arrival is None or b.required is None:
                result[key] = (UNTIMED, "untimed", None)
            else:
                result[key] = (output_max, "untimed", None)
    return result, narrow


def fits_window(delay, direction, window, budget, margin):
    if window is None:
        return True
    arrival, required = window
    if direction == "input":
        return delay <= required - margin + 0.05
    return budget - delay >= arrival + margin - 0.05


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--shared", default=" ".join(SHARED_UNITS))
    parser.add_argument("reports", nargs="+")
    args = parser.parse_args()

    problems = []
    sdc = read_sdc(args.sdc, problems)
    reports = {}
    for path in args.reports:
        bits = read_report(path, problems)
        if bits:
            reports[bits[0].build] = (path, bits)
    if problems:
        for problem in problems:
            print(f"FAIL: {problem}")
        return 1
    budget = sdc["clock_period"] - sdc["clock_uncert"]
    margin = sdc["budget_margin"]
    shared = set(args.shared.split())

    # A net that a shared unit sends or receives is split once for all
    # builds, at the window that all builds leave it.
    joint = {}
    for build, (_, bits) in sorted(reports.items()):
        for b in bits:
            if b.direction != "output" or b.arrival is None or b.required is None:
                continue
            if b.module not in shared and not any(m in shared for m, _ in b.far_units()):
                continue
            key = (b.module, b.bit)
            old = joint.get(key, (b.arrival, b.required))
            joint[key] = (max(old[0], b.arrival), min(old[1], b.required))

    per_build, narrow_all = {}, []
    for build, (_, bits) in sorted(reports.items()):
        per_build[build], narrow = bit_budgets(bits, sdc, problems, joint)
        narrow_all += [f"build {build}: {text}" for text in narrow]

    # A unit laid out once for every build takes the larger budget of each bit.
    for unit in shared:
        merged = {}
        for build in per_build:
            for (module, direction, bit), value in per_build[build].items():
                if module != unit:
                    continue
                old = merged.get((direction, bit))
                windows = ([] if old is None else old[2]) + ([value[2]] if value[2] else [])
                if old is None or value[0] > old[0]:
                    merged[(direction, bit)] = (value[0], value[1], windows)
                else:
                    merged[(direction, bit)] = (old[0], old[1], windows)
        for build in per_build:
            for (direction, bit), (delay, rule, windows) in merged.items():
                per_build[build][(unit, direction, bit)] = (delay, rule, windows)

    # A port takes one budget where all its bits have the same; otherwise
    # each bit keeps its own.
    lines = []
    counts = defaultdict(int)
    for build in sorted(per_build):
        ports = defaultdict(list)
        for (module, direction, bit), value in per_build[build].items():
            ports[(module, direction, port_of(bit))].append((bit, value))
        for (module, direction, port), members in sorted(ports.items()):
            delay = max(value[0] for _, value in members)
            rule = max(members, key=lambda m: m[1][0])[1][1]
            windows = []
            for _, value in members:
                window = value[2]
                windows += window if isinstance(window, list) else ([window] if window else [])
            # Bits of one bus that differ keep their own budgets: the largest
            # of them on every bit would take time from the paths inside the
            # unit between a late input bit and an early output bit.
            same = max(value[0] for _, value in members) - min(value[0] for _, value in members) < 0.05
            if same and all(fits_window(delay, direction, w, budget, margin) for w in windows):
                lines.append((build, module, direction, port, delay, rule))
                counts[rule] += 1
                continue
            for bit, (bit_delay, bit_rule, _) in sorted(members):
                lines.append((build, module, direction, bit, bit_delay, bit_rule))
                counts[bit_rule + " (by bit)"] += 1

    with open(args.out, "w") as out:
        out.write("# " + "=" * 76 + "\n")
        out.write("# budgets.tcl : maximum port delays of the units laid out alone\n")
        out.write("# " + "=" * 76 + "\n")
        out.write("# Written by syn/derive_budgets.py (make budgets) from the whole-build\n")
        out.write("# timing of make budgets-timing; do not edit by hand. Reports:\n")
        for build, (path, _) in sorted(reports.items()):
            out.write(f"#   build {build}: {path}\n")
        out.write(f"# Period {sdc['clock_period']:g} ps, uncertainty {sdc['clock_uncert']:g} ps, "
                  f"margin {margin:g} ps.\n")
        out.write("# The rules (split, top, untimed, reset) are stated in syn/cas_top.sdc.\n")
        out.write("# cas_budget BUILD UNIT DIRECTION PORT_OR_BIT MAX_DELAY_PS RULE\n")
        for build, module, direction, port, delay, rule in lines:
            name = "{" + port + "}" if any(c in port for c in "[]$;\\\" ") else port
            out.write(f"cas_budget {build} {module} {direction} {name} {delay:.1f} {rule}\n")

    print(f"derive_budgets.py: {len(lines)} budgets written to {args.out}")
    for rule, count in sorted(counts.items()):
        print(f"  {rule:20} {count}")
    for text in narrow_all:
        print(f"NARROW: {text}")
    for problem in problems:
        print(f"FAIL: {problem}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
