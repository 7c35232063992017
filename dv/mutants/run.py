#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run the test that must catch it.

A mutant is killed when its test fails, the testbench's cycle watchdog included. A mutant that
does not build, or whose run exceeds the wall-clock limit, is reported as such and is no kill.
"""

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"


def make_copy(destination):
    """A fresh copy of the committed project."""
    if destination.exists():
        shutil.rmtree(destination)
    destination.mkdir(parents=True)
    archive = subprocess.run(["git", "archive", "HEAD"], cwd=ROOT, capture_output=True, check=True)
    subprocess.run(["tar", "-x", "-C", str(destination)], input=archive.stdout, check=True)


def apply(copy, row):
    path = copy / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return False
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return True


def run(row, work, limit):
    copy = work / f"mutant_{row['id']}"
    make_copy(copy)
    if not apply(copy, row):
        return "line gone"
    build = subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "--top-module", "msh_ofdm_rx",
                            "-f", "rtl/msh_ofdm_rx.f", "-f", "dv/models/msh_sram_models.f"],
                           cwd=copy, capture_output=True, text=True)
    if build.returncode != 0:
        return "no build"
    try:
        test = subprocess.run(["make", "--no-print-directory", row["test"], "BUILD=build"],
                              cwd=copy, capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    return "killed" if test.returncode != 0 else "survived"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per mutant")
    parser.add_argument("ids", nargs="*", help="rows to run; all if none")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    work = pathlib.Path(args.build)
    work.mkdir(parents=True, exist_ok=True)

    outcomes = {}
    for row in rows:
        outcome = run(row, work, args.limit)
        outcomes[row["id"]] = outcome
        print(f"mutant {row['id']:>3} {row['unit']:<12} {outcome:<9} {row['file']}:{row['line']}",
              flush=True)
    killed = sum(outcome == "killed" for outcome in outcomes.values())
    failed = len(outcomes) - killed
    print(f"{killed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
