#!/usr/bin/env python3
"""Summary of one gatesyn run of tools/msh_synth.tcl: cells, area, slack, macros, failing ends.

Reads the reports and the run record in the synthesis folder, writes summary.txt and
failing_by_unit.txt there, and exits 1 if a figure is missing or cannot be read.
"""

import json
import re
import sys
from collections import defaultdict
from pathlib import Path

MACRO_PREFIX = "RM_IHPSG13_"


def fail(message):
    print(f"synth summary: {message}", file=sys.stderr)
    sys.exit(1)


def read_text(path):
    if not path.is_file():
        fail(f"{path} is missing")
    return path.read_text()


def results_figures(text):
    figures = {}
    patterns = {
        "cells": r"^cells (\d+)$",
        "registers": r"^registers (\d+)$",
        "area": r"^area ([\d.]+)$",
        "worst_slack": r"^worst slack (-?[\d.]+)$",
        "total_negative_slack": r"^total negative slack (-?[\d.]+)$",
    }
    for name, pattern in patterns.items():
        match = re.search(pattern, text, re.MULTILINE)
        if not match:
            fail(f"results.rpt has no line for {name}")
        figures[name] = match.group(1)
    return figures


def estimate_slack(record):
    # The layout estimate of the run: "met with X ns to spare" or a miss
    native = record.get("native", "")
    met = re.search(r"met with (-?[\d.]+) ns to spare", native)
    if met:
        return float(met.group(1)), native
    missed = re.search(r"missed by (-?[\d.]+) ns", native)
    if missed:
        return -float(missed.group(1)), native
    fail(f"run record gives no slack: {native!r}")
    return None


def macro_counts(text):
    counts = {}
    for line in text.splitlines():
        words = line.split()
        if len(words) == 3 and words[2].startswith(MACRO_PREFIX):
            counts[words[2]] = int(words[0])
    return counts


def unit_of(pin):
    # Instance path without the register: u_unit.u_sub
    cell = pin.rsplit("/", 1)[0]
    parts = cell.split(".")
    modules = [part for part in parts[:-1] if part.startswith(("u_", "g_"))]
    return ".".join(modules) if modules else "(top)"


def failing_ends(text):
    # gatesyn writes this one line when no end fails
    if text.strip() == "no path is found":
        return []
    ends = []
    pattern = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)$")
    for line in text.splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        match = pattern.match(line)
        if not match:
            fail(f"failing_ends.rpt line not understood: {line!r}")
        ends.append((match.group(1), float(match.group(2)), match.group(3)))
    return ends


def main():
    if len(sys.argv) != 2:
        fail("usage: msh_synth_summary.py SYNTH_FOLDER")
    folder = Path(sys.argv[1])
    record = json.loads(read_text(folder / "synth.record"))
    if record.get("end") != "pass" or record.get("exit_code") != 0:
        fail(f"the run did not pass: {record.get('end')} {record.get('exit_code')}")

    figures = results_figures(read_text(folder / "results.rpt"))
    layout_slack, native = estimate_slack(record)
    macros = macro_counts(read_text(folder / "cells.rpt"))
    if not macros:
        fail("cells.rpt lists no SRAM macro")
    ends = failing_ends(read_text(folder / "failing_ends.rpt"))
    if not ends and float(figures["worst_slack"]) < 0:
        fail("failing_ends.rpt lists no end but results.rpt gives a negative worst slack")
    warnings = record.get("counts", {}).get("warnings_by_code", {})

    by_unit = defaultdict(list)
    for end, slack, start in ends:
        by_unit[(unit_of(start), unit_of(end))].append(slack)
    with open(folder / "failing_by_unit.txt", "w") as handle:
        handle.write("ends  worst slack (ns)  from -> to\n")
        for (start, end), slacks in sorted(by_unit.items(), key=lambda item: min(item[1])):
            handle.write(f"{len(slacks):5d}  {min(slacks):16.3f}  {start} -> {end}\n")

    lines = [
        f"cells                      {figures['cells']}",
        f"registers                  {figures['registers']}",
        f"area (um2)                 {float(figures['area']):.0f}",
        f"SRAM macros                {sum(macros.values())}",
        f"worst slack, layout estimate (ns)        {layout_slack:.3f}",
        f"worst slack, ideal clocks, unrepaired (ns) {float(figures['worst_slack']):.3f}",
        f"total negative slack, unrepaired (ns)      {float(figures['total_negative_slack']):.1f}",
        f"failing ends, unrepaired   {len(ends)}",
        "warnings                   "
        + (", ".join(f"{code} x{count}" for code, count in sorted(warnings.items())) or "none"),
        "",
    ]
    lines += [f"  {count:3d}  {name}" for name, count in sorted(macros.items())]
    lines += ["", native]
    (folder / "summary.txt").write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
