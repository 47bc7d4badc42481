#!/usr/bin/env python3
# ============================================================================
# drop_ports.py : outputs of a netlist's top turned into wires
# ============================================================================
"""Turn outputs of a netlist's top module into plain wires.

Usage: tools/drop_ports.py NETLIST TOP OUT PORT..

The copy keeps every cell and net, so that the logic that drove such an
output is still there. A port that is not an output of TOP, or that is
declared more than once, fails the run.
"""

import re
import sys


def verilog_name(name):
    if re.fullmatch(r"[A-Za-z_][A-Za-z0-9_$]*", name):
        return name
    return "\\" + name + " "


def drop_ports(text, top, ports):
    header = re.search(r"\bmodule\s+" + re.escape(top) + r"\s*\((.*?)\);", text, re.S)
    if header is None:
        sys.exit(f"drop_ports.py: no module {top}")

    # Header list
    names = [item.strip() for item in header.group(1).split(",")]
    wanted = {verilog_name(port).strip() for port in ports}
    missing = wanted - set(names)
    if missing:
        sys.exit(f"drop_ports.py: not in the port list of {top}: {', '.join(sorted(missing))}")
    kept = [name for name in names if name not in wanted]
    body_start = header.end()
    body_end = text.find("endmodule", body_start)
    if body_end < 0:
        sys.exit(f"drop_ports.py: module {top} has no end")

    # Declarations
    body = text[body_start:body_end]
    for port in ports:
        declaration = re.compile(
            r"^(\s*)output(\s+\[[^\]]+\])?\s+" + re.escape(verilog_name(port).strip()) + r"\s*;",
            re.M,
        )
        body, count = declaration.subn(lambda m: f"{m.group(1)}wire{m.group(2) or ''} "
                                       f"{verilog_name(port).strip()} ;", body)
        if count != 1:
            sys.exit(f"drop_ports.py: {port} is declared as an output {count} times in {top}")

    # An escaped name ends at white space, so one goes before each comma
    new_header = f"module {top}(" + " ,\n    ".join(kept) + " );"
    return text[:header.start()] + new_header + body + text[body_end:]


def main():
    if len(sys.argv) < 5:
        sys.exit(__doc__)
    netlist, top, out = sys.argv[1:4]
    with open(netlist, encoding="utf-8") as source:
        text = source.read()
    with open(out, "w", encoding="utf-8") as target:
        target.write(drop_ports(text, top, sys.argv[4:]))


if __name__ == "__main__":
    main()
