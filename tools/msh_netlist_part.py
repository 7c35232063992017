#!/usr/bin/env python3
"""Cuts one module out of a hierarchical gate netlist for an equivalence job of its own.

Usage: msh_netlist_part.py NETLIST MODULE OUTPUT [--alone]

Writes MODULE and every module of NETLIST below it; with --alone, MODULE without the modules
it instantiates, which the job then takes as black boxes. Exits 1 if MODULE is not defined.
"""

import re
import sys
from pathlib import Path

MODULE_START = re.compile(r"^\s*module\s+(\\\S+|[A-Za-z_][\w$]*)", re.MULTILINE)
INSTANCE = re.compile(r"^\s*(\\\S+|[A-Za-z_][\w$]*)\s+(?:#\s*\(.*?\)\s*)?(\\\S+|[A-Za-z_][\w$\[\]]*)\s*\(",
                      re.MULTILINE)


def fail(message):
    print(f"netlist part: {message}", file=sys.stderr)
    sys.exit(1)


def split_modules(text):
    modules = {}
    starts = list(MODULE_START.finditer(text))
    for start in starts:
        end = text.find("endmodule", start.end())
        if end < 0:
            fail(f"module {start.group(1)} has no endmodule")
        modules[start.group(1)] = text[start.start():end + len("endmodule")]
    return modules


def main():
    args = [arg for arg in sys.argv[1:] if arg != "--alone"]
    alone = "--alone" in sys.argv[1:]
    if len(args) != 3:
        fail("usage: msh_netlist_part.py NETLIST MODULE OUTPUT [--alone]")
    netlist, top, output = args
    modules = split_modules(Path(netlist).read_text())
    if top not in modules:
        fail(f"{top} is not defined in {netlist}")

    order = [top]
    if not alone:
        for name in order:
            for match in INSTANCE.finditer(modules[name]):
                child = match.group(1)
                if child in modules and child not in order:
                    order.append(child)
    Path(output).write_text("\n\n".join(modules[name] for name in order) + "\n")
    print(f"{output}: {', '.join(order)}")


if __name__ == "__main__":
    main()
