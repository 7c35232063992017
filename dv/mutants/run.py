#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the project and run the test that must catch it.

A mutant is killed when its test fails, the testbench's cycle watchdog included. Each row's test
runs without -k, so its first failing sub-target ends it. A mutant that does not build, whose line
is gone, or whose run exceeds the wall-clock limit is reported as such and is no kill. A row that
survives passes only when a proof named in the table shows it equivalent, or when the table gives
its waiver.

Before the rows run, every test named in the selected rows runs once on an unchanged copy (its
baseline), which must pass: a test that fails without a mutant kills nothing. The Verilator
programs of that copy are then the starting point of each of its rows, which copy them into their
own folder, so that make rebuilds only the testbenches whose sources the mutant touches. No row
writes into another's folder; only the compiler cache is shared. Proofs run from the start, each
on its own unchanged copy.
"""

import argparse
import concurrent.futures
import csv
import os
import pathlib
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"

# Suites with the longest runs first, so that none is left to run alone at the end
LONGEST_FIRST = ["test-chan-est", "test-chan-est-case-window_positions", "test-track", "test-acq",
                 "test-fine-timing", "test-frontend", "test-frontend-rsmp", "test-tps", "test-fft",
                 "test-regfile", "test-power-ctrl", "test-common"]

OUTCOMES = ["killed", "survived", "waived", "proved", "no build", "line gone", "timeout",
            "no baseline"]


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


def mutated_text(text, row):
    """The file's text with the row's fault applied, or None when its line is gone."""
    lines = text.splitlines(keepends=True)
    index = locate(lines, row)
    if index is None:
        return None
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    return "".join(lines)


def apply(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return False
    text = mutated_text(path.read_text(), row)
    if text is None:
        return False
    path.write_text(text)
    return True


def lint_top(copy, row):
    """The module whose elaboration shows that a row's mutant builds: the top of the unit that
    holds the line (named after the unit's file list), with the design's files; the whole
    receiver for the shared blocks, which every unit uses."""
    folder = (copy / row["file"]).parent
    for listing in folder.glob("*.f"):
        source = folder / f"{listing.stem}.sv"
        if source.exists() and re.search(rf"^\s*module\s+{listing.stem}\b", source.read_text(),
                                         re.MULTILINE):
            return listing.stem
    return "msh_ofdm_rx"


def strip(folder, keep):
    """Remove everything in a folder but the executables of the folders in keep. A rebuilt
    testbench takes its unchanged objects from the compiler cache, so only the programs are kept,
    which keeps each row's copy small."""
    for path in folder.iterdir():
        if path.is_dir() and not path.is_symlink():
            if path in keep:
                for item in path.iterdir():
                    if item.is_dir() and not item.is_symlink():
                        shutil.rmtree(item)
                    elif not (item.is_file() and os.access(item, os.X_OK)):
                        item.unlink()
            elif any(path in kept.parents for kept in keep):
                strip(path, keep)
            else:
                shutil.rmtree(path)
        else:
            path.unlink()


class Runner:
    def __init__(self, work, limit, environment):
        self.work = work
        self.limit = limit
        self.environment = environment
        self.processes = set()
        self.lock = threading.Lock()
        self.cpu_seconds = 0.0
        self.stopping = False
        self.local = threading.local()

    def command(self, arguments, cwd, log, limit=None):
        """Run a command in its own process group with its output in a log; returns its exit
        status, or None when it ran past the limit (the whole group is then stopped). The
        processor time of the command and its children is added to the runner's total."""
        with self.lock:
            if self.stopping:
                return None
            with open(log, "w") as handle:
                process = subprocess.Popen(arguments, cwd=cwd, stdout=handle,
                                           stderr=subprocess.STDOUT, env=self.environment,
                                           start_new_session=True)
            self.processes.add(process)
        deadline = None if limit is None else time.monotonic() + limit
        status, pid, usage = None, 0, None
        try:
            while True:
                pid, code, usage = os.wait4(process.pid, os.WNOHANG)
                if pid:
                    status = os.waitstatus_to_exitcode(code)
                    break
                if deadline is not None and time.monotonic() > deadline:
                    os.killpg(process.pid, signal.SIGKILL)
                    pid, code, usage = os.wait4(process.pid, 0)
                    break
                time.sleep(0.2)
        finally:
            with self.lock:
                self.processes.discard(process)
                if pid and usage is not None:
                    self.cpu_seconds += usage.ru_utime + usage.ru_stime
                    self.local.cpu = getattr(self.local, "cpu", 0.0) + usage.ru_utime \
                        + usage.ru_stime
            process.returncode = 0
        return status

    def stop_all(self, *_):
        """Stop every running command and start no more (on an interrupt or a termination)."""
        with self.lock:
            self.stopping = True
            for process in self.processes:
                try:
                    os.killpg(process.pid, signal.SIGKILL)
                except ProcessLookupError:
                    pass

    def make(self, copy, test, log, limit=None):
        # One job: without -k, the first failing sub-target ends the run
        return self.command(["make", "--no-print-directory", "-j1", test, "BUILD=build",
                             "JOBS=1", "TOP_PARALLEL=1"], copy, log, limit)

    def baseline(self, test):
        """Run a test on an unchanged copy; keep only its Verilator builds for the rows."""
        self.local.cpu = 0.0
        copy = self.work / f"baseline_{test}"
        make_copy(copy)
        start = time.monotonic()
        status = self.make(copy, test, self.work / f"baseline_{test}.log", self.limit)
        seconds = time.monotonic() - start
        seconds = (seconds, self.local.cpu)
        if status != 0:
            return False, seconds
        build = copy / "build"
        keep = {path.parent for path in build.rglob("*__verFiles.dat")}
        strip(build, keep)
        return True, seconds

    def proof(self, row):
        """Run a row's proof target on an unchanged copy (the proof applies the fault itself)."""
        copy = self.work / f"proof_{row['id']}"
        make_copy(copy)
        status = self.make(copy, row["proof"], self.work / f"mutant_{row['id']}.proof.log",
                           self.limit)
        shutil.rmtree(copy, ignore_errors=True)
        return status

    def row(self, row, seed, proof=None):
        copy = self.work / f"mutant_{row['id']}"
        if copy.exists():
            shutil.rmtree(copy)
        shutil.copytree(seed, copy, symlinks=True)
        if not apply(copy, row):
            return "line gone"
        lint = self.command(["verilator", "--lint-only", "-Wno-fatal", "--top-module",
                             lint_top(copy, row), "-f", "rtl/msh_ofdm_rx.f", "-f",
                             "dv/models/msh_sram_models.f"], copy,
                            self.work / f"mutant_{row['id']}.lint.log", self.limit)
        if lint != 0:
            return "no build"
        status = self.make(copy, row["test"], self.work / f"mutant_{row['id']}.log", self.limit)
        if status is None:
            return "timeout"
        if status != 0:
            outcome = "killed"
        elif proof is not None:
            proved = proof.result()
            outcome = "proved" if proved == 0 else ("timeout" if proved is None else "survived")
        else:
            outcome = "waived" if row.get("waiver") else "survived"
        # a copy that was killed or survived has done its work; keep only its log
        shutil.rmtree(copy, ignore_errors=True)
        return outcome


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--limit", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--jobs", type=int, default=1, help="mutants run at once")
    parser.add_argument("ids", nargs="*", help="rows to run; all if none")
    args = parser.parse_args()

    with TABLE.open() as handle:
        rows = list(csv.DictReader(handle))
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    work = pathlib.Path(args.build).resolve()
    if work.exists():
        for path in work.iterdir():
            if path.name != "ccache":
                shutil.rmtree(path) if path.is_dir() else path.unlink()
    work.mkdir(parents=True, exist_ok=True)

    environment = dict(os.environ)
    # Every row compiles mostly the same C++; the compiler cache is the one thing they share
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment["CCACHE_DIR"] = str(work / "ccache")
    environment.pop("MAKEFLAGS", None)
    environment.pop("MFLAGS", None)
    environment.pop("MAKELEVEL", None)
    runner = Runner(work, args.limit, environment)
    signal.signal(signal.SIGINT, runner.stop_all)
    signal.signal(signal.SIGTERM, runner.stop_all)

    def order(test):
        return LONGEST_FIRST.index(test) if test in LONGEST_FIRST else len(LONGEST_FIRST)

    tests = sorted({row["test"] for row in rows}, key=order)
    rows.sort(key=lambda row: (order(row["test"]), int(row["id"])))
    start = time.monotonic()
    outcomes = {}
    print(f"mutants: {len(rows)} rows against {len(tests)} tests, {args.jobs} at once, "
          f"limit {args.limit} s a run", flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        # proofs first, since they need no baseline and are among the longest runs
        proofs = {row["id"]: pool.submit(runner.proof, row) for row in rows if row.get("proof")}
        baselines = {test: pool.submit(runner.baseline, test) for test in tests}

        def run_row(row):
            passed, _ = baselines[row["test"]].result()
            began = time.monotonic()
            runner.local.cpu = 0.0
            if not passed:
                return began, "no baseline", 0.0
            outcome = runner.row(row, work / f"baseline_{row['test']}", proofs.get(row["id"]))
            return began, outcome, runner.local.cpu

        for test, future in baselines.items():
            future.add_done_callback(lambda done, test=test: print(
                f"baseline {test:<18} {'passed' if done.result()[0] else 'FAILED'} "
                f"{done.result()[1][0]:5.0f} s {done.result()[1][1]:5.0f} s cpu", flush=True))
        futures = {}
        for row in rows:
            futures[pool.submit(run_row, row)] = row
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            began, outcome, cpu = future.result()
            outcomes[row["id"]] = outcome
            print(f"mutant {row['id']:>3} {row['unit']:<12} {outcome:<11} {row['test']:<18} "
                  f"{time.monotonic() - began:5.0f} s {cpu:5.0f} s cpu  "
                  f"{row['file']}:{row['line']}",
                  flush=True)
    if runner.stopping:
        sys.exit("mutants: interrupted")

    counts = {outcome: 0 for outcome in OUTCOMES}
    passed, failed = 0, 0
    for row in sorted(rows, key=lambda row: int(row["id"])):
        outcome = outcomes[row["id"]]
        counts[outcome] += 1
        if outcome in ("killed", "proved"):
            passed += 1
        elif outcome == "waived":
            print(f"mutant {row['id']} survives, waived: {row['waiver']}")
            passed += 1
        else:
            print(f"FAILED: mutant {row['id']} {outcome}; log {work}/mutant_{row['id']}.log")
            failed += 1
    print(f"mutants: {len(rows)} rows, {counts['killed']} killed, {counts['survived']} survived, "
          f"{counts['waived']} waived, {counts['proved']} proved equivalent, "
          f"{counts['no build']} did not build, {counts['line gone']} line gone, "
          f"{counts['timeout']} timed out, {counts['no baseline']} without a passing baseline")
    print(f"mutants took {time.monotonic() - start:.0f} s on {args.jobs} jobs, "
          f"{runner.cpu_seconds:.0f} s of processor time")
    print(f"{passed} passed, {failed} failed")
    sys.exit(0 if failed == 0 else 1)


if __name__ == "__main__":
    main()
