#!/usr/bin/env python3
"""Layout summary of one run of the stock flow: slack at each corner, routing, antenna, area.

Reads 6_figures.rpt (written by syn/pnr/final_figures.tcl after the final report), the detailed
route log and the results under FLOW_FOLDER, writes SUMMARY, and exits 1 if a figure is missing,
unread or violated (negative slack, a routing or antenna fault, an unrouted net).
"""

import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
CORNERS = ("slow", "fast")
SLACKS = [
    (f"{check}_{kind}_{corner}", f"{check} {label}, {corner} (ns)")
    for corner in CORNERS
    for check in ("setup", "hold")
    for kind, label in (("worst_slack", "worst slack"), ("total_negative_slack", "total negative"))
]
COUNTS = [
    ("unrouted_nets", "unrouted nets"),
    ("antenna_violations", "antenna violations"),
]
AREAS = [
    ("cells_count", "logic cells"),
    ("cells_area_um2", "logic cell area (um2)"),
    ("macros_count", "macros"),
    ("macros_area_um2", "macro area (um2)"),
    ("physical_cells_count", "fill, tap and antenna cells"),
]


def fail(message):
    print(f"layout summary: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def read_figures(path):
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip() or line.startswith("wrote "):
            continue
        match = re.fullmatch(r"(\w+) (-?\d+(?:\.\d+)?)", line.strip())
        if not match:
            fail(f"{path}:{number}: unread line: {line!r}")
        figures[match.group(1)] = float(match.group(2))
    return figures


def main():
    if len(sys.argv) != 4:
        fail("usage: msh_pnr_summary.py FLOW_FOLDER NICKNAME SUMMARY")
    flow = Path(sys.argv[1])
    nickname = sys.argv[2]
    reports = flow / "reports" / PLATFORM / nickname / "base"
    logs = flow / "logs" / PLATFORM / nickname / "base"
    results = flow / "results" / PLATFORM / nickname / "base"

    figures = read_figures(reports / "6_figures.rpt")
    for key, _ in SLACKS + COUNTS + AREAS:
        if key not in figures:
            fail(f"no figure {key} in 6_figures.rpt")

    route = read_text(logs / "5_2_route.log")
    drc_counts = re.findall(r"Number of violations = (\d+)\.", route)
    if not drc_counts:
        fail("no routing violation count in 5_2_route.log")
    figures["routing_violations"] = float(drc_counts[-1])
    if not (results / "6_final.gds").is_file():
        fail("no final GDS")

    faults = []
    lines = []
    for key, label in SLACKS:
        value = figures[key]
        lines.append(f"{label:40s}{value:+.3f}")
        if value < 0:
            faults.append(f"{label} is {value:+.3f}")
    for key, label in [("routing_violations", "routing violations")] + COUNTS:
        value = int(figures[key])
        lines.append(f"{label:40s}{value}")
        if value:
            faults.append(f"{value} {label}")
    for key, label in AREAS:
        value = figures[key]
        lines.append(f"{label:40s}{value:.0f}")

    Path(sys.argv[3]).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    if faults:
        fail("; ".join(faults))


if __name__ == "__main__":
    main()
