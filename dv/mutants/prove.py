#!/usr/bin/env python3
"""Prove a mutant of the table equivalent to the RTL with Yosys's equivalence checker.

The module that holds the row's line is read twice from a build's file list, as it is (gold) and
with the row's fault (gate), flattened, with the RAM wrapper kept as a black box that both sides
share, and with its memories mapped to logic. equiv_make pairs the two by their signal names,
equiv_simple and equiv_induct prove every pair, and equiv_status -assert fails when any pair is
left unproven. Every register of the module is a free state shared by both sides, so the proof
holds for every value a register can take, not only the values reached from reset.

With --control NEW the fault is replaced by another text for the same line, which must not be
equivalent: the run passes only when the proof then fails, which shows that the proof can fail.
"""

import argparse
import csv
import pathlib
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "mutants"))
import run  # noqa: E402  the table's own rule for finding a row's line

YOSYS = "yosys"


def tree(destination, row=None, new=None):
    """A copy of the RTL and the SRAM models, with the row's fault (or the control text) applied."""
    if destination.exists():
        shutil.rmtree(destination)
    for folder in ("rtl", "dv/models"):
        shutil.copytree(ROOT / folder, destination / folder)
    if row is not None:
        fault = dict(row, new=new) if new is not None else row
        path = destination / row["file"]
        text = run.mutated_text(path.read_text(), fault)
        if text is None:
            sys.exit(f"mutant {row['id']}: line gone")
        path.write_text(text)


def elaborate(folder, build, top, output, log):
    script = (f"read_slang -f rtl/{build}.f -f dv/models/msh_sram_models.f --top {top} "
              f"--blackboxed-module msh_ram_sp; "
              f"prep -flatten -top {top}; memory; async2sync; rename {top} {output.stem}; "
              f"write_rtlil {output}")
    return subprocess.run([YOSYS, "-q", "-l", str(log), "-p", script], cwd=folder,
                          capture_output=True, text=True).returncode == 0


def prove(work, build, top, gate_tree, label):
    """True when every signal pair of gold and gate is proved equal."""
    gold = work / f"gold_{build}.il"
    gate = work / f"gate_{build}_{label}.il"
    if not gold.exists() and not elaborate(work / "gold", build, top, gold,
                                           work / f"gold_{build}.log"):
        sys.exit(f"{build}: the RTL does not elaborate; see {work}/gold_{build}.log")
    if not elaborate(gate_tree, build, top, gate, work / f"gate_{build}_{label}.log"):
        sys.exit(f"{build}: the {label} does not elaborate; see {work}/gate_{build}_{label}.log")
    log = work / f"equiv_{build}_{label}.log"
    script = (f"read_rtlil {gold}; read_rtlil {gate}; "
              f"equiv_make {gold.stem} {gate.stem} equiv; hierarchy -top equiv; "
              f"equiv_struct; equiv_simple; equiv_induct; equiv_status -assert")
    result = subprocess.run([YOSYS, "-q", "-l", str(log), "-p", script], capture_output=True,
                            text=True)
    unproven = [line.strip() for line in log.read_text().splitlines()
                if "unproven $equiv cells in module" in line]
    print(f"{label} at {build}: {'equivalent' if result.returncode == 0 else 'NOT proved'}"
          f"{' (' + unproven[-1] + ')' if unproven and result.returncode != 0 else ''}",
          flush=True)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("id", help="row of the mutant table")
    parser.add_argument("--top", required=True, help="module that holds the row's line")
    parser.add_argument("--builds", nargs="+", required=True, help="file lists under rtl/")
    parser.add_argument("--control", help="a non-equivalent text for the row's line")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutant_proofs"))
    args = parser.parse_args()

    with run.TABLE.open() as handle:
        rows = {row["id"]: row for row in csv.DictReader(handle)}
    row = rows[args.id]
    work = pathlib.Path(args.work).resolve() / f"row{args.id}"
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    start = time.monotonic()
    tree(work / "gold")
    tree(work / "mutant", row)
    failed = 0
    for build in args.builds:
        if not prove(work, build, args.top, work / "mutant", "mutant"):
            failed += 1
    if args.control:
        tree(work / "control", row, args.control)
        if prove(work, args.builds[0], args.top, work / "control", "control"):
            print(f"FAILED: the control fault '{args.control}' was proved equivalent, so the "
                  f"proof cannot tell")
            failed += 1
        else:
            print("the control fault is not proved, as it must not be")
    print(f"mutant {args.id}: {'proved equivalent' if failed == 0 else 'NOT proved'} at "
          f"{', '.join(args.builds)} in {time.monotonic() - start:.0f} s")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
