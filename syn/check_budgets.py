#!/usr/bin/env python3
# ============================================================================
# check_budgets.py : do the unit port budgets fit the whole build?
# ============================================================================
"""Check the port budgets of one build against its whole-build timing.

Usage: syn/check_budgets.py --sdc syn/cas_top.sdc --budgets syn/budgets.tcl REPORT

REPORT is the boundary report of make budgets-timing for one build. The check
fails on
- a missing or cut report, a missing budget file or SDC figure, a line of
  either file that it cannot read;
- a port bit of a unit (but the clock) without a maximum budget;
- a connection between two units whose budgets together leave the path more
  than the period less the uncertainty: receiver's input delay X plus
  sender's output delay Y below P - unc (a connection that no timed path of
  the whole build crosses, a constant or a bit that nothing timed reads, has
  no path to fit, and is counted apart);
- a split point outside the net's window in the whole build, with the margin
  of the SDC: the sender's required time at the port, P - unc - Y, before the
  net's latest arrival plus the margin, or the receiver's assumed arrival X
  after its earliest required time less the margin.
It prints BUDGETS PASSED or BUDGETS FAILED.
"""

import argparse
import sys

from budget_lib import CLOCK_PORTS, budget_of, read_budgets, read_report, read_sdc

EPSILON = 0.05  # ps, the rounding of budgets.tcl


def main():
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--sdc", required=True)
    parser.add_argument("--budgets", required=True)
    parser.add_argument("report")
    args = parser.parse_args()

    problems = []
    sdc = read_sdc(args.sdc, problems)
    budgets = read_budgets(args.budgets, problems)
    bits = read_report(args.report, problems)
    if not sdc.get("clock_period") or "clock_uncert" not in sdc or "budget_margin" not in sdc or not bits:
        for problem in problems:
            print(f"FAIL: {problem}")
        print("BUDGETS FAILED")
        return 1
    build = bits[0].build
    budget = sdc["clock_period"] - sdc["clock_uncert"]
    margin = sdc["budget_margin"]

    # Every port bit of every unit has a budget.
    outputs = {}
    for b in bits:
        if b.build != build:
            problems.append(f"{args.report}: a line of build {b.build} in a report of build {build}")
        if b.direction == "output":
            outputs[(b.module, b.bit)] = b
        if b.bit in CLOCK_PORTS:
            continue
        if budget_of(budgets, build, b.module, b.direction, b.bit) is None:
            problems.append(f"{b.module} ({b.instance}): {b.direction} {b.bit} has no budget")

    # Every connection between units fits the period, and its split lies in
    # the net's window.
    connections, untimed, worst_fit, worst_send, worst_recv = 0, 0, None, None, None
    for b in bits:
        if b.direction != "input" or b.bit in CLOCK_PORTS:
            continue
        senders = [u for u in b.far_units() if u in outputs]
        if len(senders) > 1:
            problems.append(f"{b.module} {b.bit}: driven from {len(senders)} unit outputs")
        for sender_module, sender_bit in senders:
            sender = outputs[(sender_module, sender_bit)]
            x = budget_of(budgets, build, b.module, "input", b.bit)
            y = budget_of(budgets, build, sender_module, "output", sender_bit)
            if x is None or y is None:
                continue  # reported above
            name = f"{sender_module} {sender_bit} -> {b.module} {b.bit}"
            if sender.arrival is None or sender.required is None or b.required is None:
                # No timed path of the whole build crosses the net: a
                # constant, or a bit that nothing timed reads. Its budgets
                # must be those of the rule untimed.
                untimed += 1
                continue
            connections += 1
            spare = x[0] + y[0] - budget
            if worst_fit is None or spare < worst_fit[0]:
                worst_fit = (spare, name)
            if spare < -EPSILON:
                problems.append(f"{name}: X {x[0]:.1f} + Y {y[0]:.1f} ps leaves the path "
                                f"{-spare:.1f} ps more than P - unc = {budget:g} ps")
            # The window runs from the arrival at the sender's port to the
            # required time at the receiver's; glue cells that synthesis put
            # between kept units count on the receiver's side.
            send_room = (budget - y[0]) - sender.arrival
            recv_room = b.required - x[0]
            if worst_send is None or send_room < worst_send[0]:
                worst_send = (send_room, name)
            if worst_recv is None or recv_room < worst_recv[0]:
                worst_recv = (recv_room, name)
            if send_room < margin - EPSILON:
                problems.append(f"{name}: the sender's required time {budget - y[0]:.1f} ps is "
                                f"{send_room:.1f} ps after the net's arrival {sender.arrival:.1f} ps, "
                                f"less than the margin {margin:g} ps")
            if recv_room < margin - EPSILON:
                problems.append(f"{name}: the receiver's input delay {x[0]:.1f} ps is "
                                f"{recv_room:.1f} ps before its required time {b.required:.1f} ps, "
                                f"less than the margin {margin:g} ps")

    print(f"check_budgets.py: build {build}, {len(bits)} port bits, {connections} timed connections "
          f"between units, {untimed} that no timed path crosses")
    print(f"  period less uncertainty {budget:g} ps, margin {margin:g} ps")
    if worst_fit:
        print(f"  least X + Y - (P - unc): {worst_fit[0]:.1f} ps ({worst_fit[1]})")
    if worst_send:
        print(f"  least room of a sender:   {worst_send[0]:.1f} ps ({worst_send[1]})")
    if worst_recv:
        print(f"  least room of a receiver: {worst_recv[0]:.1f} ps ({worst_recv[1]})")
    if connections == 0:
        problems.append("no connection between units was found")
    for problem in problems[:200]:
        print(f"FAIL: {problem}")
    if len(problems) > 200:
        print(f"FAIL: ... and {len(problems) - 200} more")
    print("BUDGETS PASSED" if not problems else "BUDGETS FAILED")
    return 0 if not problems else 1


if __name__ == "__main__":
    sys.exit(main())
