#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run the test that must catch it.

A mutant is killed when its test fails, the testbench's cycle watchdog included. A mutant that
does not build, whose line is gone, or whose run exceeds the wall-clock limit is reported as such
and is no kill. A row that survives passes only when the table gives its waiver.
"""

import argparse
import concurrent.futures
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


def locate(lines, row):
    """Index of the row's line: its number, or, where later edits moved it, the matching line
    nearest to that number. None when the text is gone."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    if not matches:
        return None
    return min(matches, key=lambda number: abs(number - index))


def apply(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return False
    lines = path.read_text().splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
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
        test = subprocess.run(["make", "--no-print-directory", row["test"], "BUILD=build",
                               "JOBS=2", "TOP_PARALLEL=2"],
                              cwd=copy, capture_output=True, text=True, timeout=limit)
    except subprocess.TimeoutExpired:
        return "timeout"
    outcome = "killed" if test.returncode != 0 else "survived"
    # a copy that passed or failed has done its work; keep only failures to build or run
    shutil.rmtree(copy, ignore_errors=True)
    return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--limit", type=int, default=1800, help="wall-clock seconds per mutant")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("ids", nargs="*", help="rows to run; all if none")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    work = pathlib.Path(args.build)
    work.mkdir(parents=True, exist_ok=True)

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run, row, work, args.limit): row for row in rows}
        outcomes = {}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            outcome = future.result()
            outcomes[row["id"]] = outcome
            print(f"mutant {row['id']:>3} {row['unit']:<12} {outcome:<9} {row['test']:<18} "
                  f"{row['file']}:{row['line']}", flush=True)

    passed, failed = 0, 0
    for row in rows:
        outcome = outcomes[row["id"]]
        if outcome == "killed":
            passed += 1
        elif outcome == "survived" and row.get("waiver"):
            print(f"mutant {row['id']} survives, waived: {row['waiver']}")
            passed += 1
        else:
            print(f"FAILED: mutant {row['id']} {outcome}")
            failed += 1
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
