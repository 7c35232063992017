#!/usr/bin/env python3
"""Summary of one layout run of the stock flow: slack at the slow corner, hold, routing faults.

Reads the flow's final report and logs under FLOW_FOLDER for the design nickname, writes
summary.txt beside the flow folder, and exits 1 if a figure is missing or cannot be read.
"""

import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"


def fail(message):
    print(f"layout summary: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def figure(text, pattern, name):
    match = re.search(pattern, text, re.MULTILINE)
    if not match:
        fail(f"no figure for {name}")
    return match.group(1)


def main():
    if len(sys.argv) != 4:
        fail("usage: msh_pnr_summary.py FLOW_FOLDER NICKNAME SUMMARY")
    flow = Path(sys.argv[1])
    nickname = sys.argv[2]
    reports = flow / "reports" / PLATFORM / nickname / "base"
    logs = flow / "logs" / PLATFORM / nickname / "base"
    results = flow / "results" / PLATFORM / nickname / "base"

    finish = read_text(reports / "6_finish.rpt")
    route = read_text(logs / "5_2_route.log")
    report = read_text(logs / "6_report.log")
    if not (results / "6_final.gds").is_file():
        fail("no final GDS")

    definition = read_text(results / "6_final.def")
    units = float(figure(definition, r"^UNITS DISTANCE MICRONS (\d+)", "units"))
    die = re.search(r"^DIEAREA \( 0 0 \) \( (\d+) (\d+) \)", definition, re.MULTILINE)
    if not die:
        fail("no die area")
    die_width = float(die.group(1)) / units
    die_height = float(die.group(2)) / units

    drc_counts = re.findall(r"Number of violations = (\d+)\.", route)
    if not drc_counts:
        fail("no routing violation count")
    antenna = re.findall(r"Found (\d+) net violations", route)
    if not antenna:
        fail("no antenna count")

    lines = [
        f"die (um)                        {die_width:.0f} x {die_height:.0f}",
        "cell area and utilization       "
        + figure(report, r"^Design area (\d+ um\^2 \d+% utilization)", "design area"),
        "worst setup slack, slow (ns)    "
        + figure(finish, r"^worst slack max (\S+)", "worst slack"),
        "total negative slack (ns)       " + figure(finish, r"^tns max (\S+)", "tns"),
        "setup violations                "
        + figure(finish, r"^setup violation count (\d+)", "setup count"),
        "hold violations, both corners   "
        + figure(finish, r"^hold violation count (\d+)", "hold count"),
        "fmax, slow (MHz)                " + figure(finish, r"fmax = (\S+)", "fmax"),
        f"routing violations              {drc_counts[-1]}",
        f"antenna violations (nets)       {antenna[-1]}",
    ]
    Path(sys.argv[3]).write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
