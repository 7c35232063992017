#!/usr/bin/env python3
"""Top-level tests: model self-checks, one harness build, then stimulus, run and check per test."""

import argparse
import concurrent.futures
import json
import os
import resource
import shlex
import stat
import subprocess
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "frontend"))

from model import (bursts, check, check_branches, check_duty, check_power, mer,  # noqa: E402
                   params, selfcheck, stimulus)
import prefilter_design  # noqa: E402

HARNESS = ["msh_tb_top.cpp"]
COVERAGE_HOOK = os.path.join(ROOT, "dv", "coverage", "msh_coverage_finish.cpp")
COVERAGE_WROTE = "coverage: wrote "
RUN_TIMEOUT_S = 3600


def build(args, filelists=None, antennas=1):
    """Verilate and compile the harness once for a build; returns the executable path. The build
    heads the longest chain of make test, so it takes its own --jobs compiler jobs rather than
    wait for slots of make's job server."""
    filelists = filelists or args.filelist
    obj = os.path.join(args.build_dir, "obj" if antennas == 1 else f"obj_{antennas}")
    defines = [f"+define+MSH_ADC_W={args.adc_w}", f"+define+MSH_MAX_FFT_LOG2={args.max_fft_log2}"]
    cflags = (f"-std=c++17 -DMSH_ADC_W={args.adc_w} -DMSH_ANTENNAS={antennas} "
              f"-I{os.path.join(ROOT, 'dv', 'harness')} -I{args.include}")
    sources = [os.path.join(ROOT, "dv", "harness", f) for f in HARNESS]
    # The start-up code runs once, and with the counters' set-up it is huge, so only the
    # per-clock code, the harness and the runtime are optimized
    options = ["-MAKEFLAGS", "OPT_FAST=-O2 OPT_GLOBAL=-O2"]
    if args.coverage:
        cflags += " -DVL_USER_FINISH"
        options += ["--coverage-line", "--coverage-user"]
        sources.append(COVERAGE_HOOK)
    # start values count as edges, as in an event simulator: a reset net that starts low resets
    # its flops before the first clock
    command = shlex.split(args.verilate) + [
        "--cc", "--exe", "--build", "-j", str(args.jobs), "--assert", "-O2",
        "--x-assign", "unique", "--x-initial", "unique", "--x-initial-edge", "-Wno-fatal",
        "--top-module", "msh_ofdm_rx", "-Mdir", obj, "-CFLAGS", cflags,
    ] + options + [item for f in filelists for item in ("-f", f)] + defines + sources
    print("build:", " ".join(shlex.quote(c) for c in command), flush=True)
    log = os.path.join(args.build_dir, "build.log" if antennas == 1 else f"build_{antennas}.log")
    t0, cpu0 = time.time(), child_cpu_seconds()
    with open(log, "w") as f:
        result = subprocess.run(command, cwd=ROOT, stdout=f, stderr=subprocess.STDOUT)
    print(f"build took {time.time() - t0:.0f} s, {child_cpu_seconds() - cpu0:.0f} s of CPU",
          flush=True)
    if result.returncode != 0:
        with open(log) as f:
            tail = f.read()[-4000:]
        print(tail)
        print(f"FAIL build (exit {result.returncode}), log {log}")
        return None
    return os.path.join(obj, "Vmsh_ofdm_rx")


class JobSlots:
    """Slots for runs side by side. Under make -j the runs take tokens from make's job server,
    so that they share the job count with the other suites; run alone, at most a fixed count.
    The first run takes the slot make gave this process."""

    def __init__(self, limit):
        self.limit = limit
        self.fd = None
        self.held = []
        auth = [word.split("=", 1)[1] for word in os.environ.get("MAKEFLAGS", "").split()
                if word.startswith("--jobserver-auth=")]
        if auth and auth[-1].startswith("fifo:"):
            self.fd = os.open(auth[-1][len("fifo:"):], os.O_RDWR | os.O_NONBLOCK)
        elif auth:
            pipe = tuple(int(fd) for fd in auth[-1].split(","))
            try:
                if not all(stat.S_ISFIFO(os.fstat(fd).st_mode) for fd in pipe):
                    raise OSError("not make's pipe")
                self.fd = os.open(f"/proc/self/fd/{pipe[0]}", os.O_RDWR | os.O_NONBLOCK)
            except OSError:
                # make did not pass its pipe (a recipe line without +), so run on our own count
                pass

    def shared(self):
        return self.fd is not None

    def take(self, running):
        """True when one more run may start now."""
        if running >= self.limit:
            return False
        if running == 0 or self.fd is None:
            return True
        try:
            token = os.read(self.fd, 1)
        except BlockingIOError:
            return False
        if not token:
            return False
        self.held.append(token)
        return True

    def give(self, running):
        """Hand back a token once a run has ended and the ones still running hold the rest."""
        while self.held and len(self.held) > max(running - 1, 0):
            os.write(self.fd, self.held.pop())


def run_all(tests, executables, args, slots):
    """Every test, the longest first so that no long one is left alone at the end; outcomes in
    list order."""
    queue = sorted(tests, key=signal_seconds, reverse=True)
    runs = {}
    pending = set()
    started = time.time()
    try:
        with concurrent.futures.ProcessPoolExecutor(max_workers=args.parallel) as pool:
            while queue or pending:
                while queue and slots.take(len(pending)):
                    test = queue.pop(0)
                    future = pool.submit(run_test, test, executables, args)
                    runs[test["name"]] = future
                    pending.add(future)
                done, pending = concurrent.futures.wait(
                    pending, timeout=0.2, return_when=concurrent.futures.FIRST_COMPLETED)
                slots.give(len(pending))
    finally:
        slots.give(0)
    source = "make's job server" if slots.shared() else "its own count"
    print(f"{len(tests)} runs took {time.time() - started:.0f} s, at most {args.parallel} at a "
          f"time from {source}", flush=True)
    return [runs[test["name"]].result() for test in tests]


def child_cpu_seconds():
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def available_cpus():
    """CPUs this process may run on, which taskset and container limits lower."""
    return len(os.sched_getaffinity(0))


def signal_seconds(test):
    """Length of a test's input signal, which sets its simulation time; the longest start first."""
    c = stimulus.full_config(test)
    g = params.Geometry(c["mode"], c["guard"], c["bandwidth"])
    symbols = c["symbols"]
    if c.get("bursts"):
        symbols = max(symbols, bursts.needed_symbols(c, g))
    if c["end_at_symbols"]:
        symbols = min(symbols, c["end_at_symbols"])
    return symbols * g.symbol_length / g.elementary_rate


def build_define(filelists, name, default):
    """A build option as the design's file lists define it (the last definition stands)."""
    value = default
    for path in filelists:
        with open(path) as f:
            for line in f:
                if line.strip().startswith(f"+define+{name}="):
                    value = int(line.strip().split("=", 1)[1])
    return value


def check_name(line):
    """Name of the check a failure line comes from: the text before its first colon."""
    return line.split(":")[0].strip()


def is_cold_start(test):
    return test.get("group") == params.COLD_START_GROUP


def cold_start_checks(test):
    """A cold start is held to both targets and judged symbol by symbol from its first output."""
    return dict(test, acquisition_symbols=params.COLD_ACQUISITION_SYMBOLS,
                tps_lock_symbols=params.COLD_TPS_LOCK_SYMBOLS, symbol_check=1)


def test_build(test):
    """The build a test runs on: one (release 1.0 ports) or two (two branches)."""
    return test.get("build", "one")


def run_test(test, executables, args):
    """One test on its build. A test with equal_to_one also runs its one-branch twin on the
    one-branch build and compares the two output streams record for record. executables maps
    each build to its executable, or is the one executable of the test's own build."""
    if isinstance(executables, str):
        executables = {test_build(test): executables}
    executable = executables.get(test_build(test))
    if executable is None:
        outcome = check.Outcome()
        outcome.fail(f"the {test_build(test)}-branch harness did not build")
        return outcome
    outcome = run_one(test, executable, args, test["name"])
    if test.get("equal_to_one"):
        twin = dict(test, build="one", as_one_branch=1)
        if executables.get("one") is None:
            outcome.fail("equality: the one-branch harness did not build")
            return outcome
        other = run_one(twin, executables["one"], args, test["name"] + "_one")
        for line in other.failures:
            outcome.fail("one-branch twin: " + line)
        check_branches.check_equal_streams(os.path.join(args.build_dir, test["name"]),
                                           os.path.join(args.build_dir, test["name"] + "_one"),
                                           outcome)
    return outcome


def run_one(test, executable, args, name):
    outdir = os.path.join(args.build_dir, name)
    # the reference quantizes like the build's ADC, and the MER bound is the build's
    test = dict(test, adc_w=args.adc_w, max_fft_log2=args.max_fft_log2)
    test.setdefault("mer_margin_db", params.mer_margin_db(args.ce_w))
    if is_cold_start(test):
        test = cold_start_checks(test)
    t0, cpu0 = time.time(), time.process_time()
    config = (bursts.generate if test.get("bursts") else stimulus.generate)(test, outdir)
    with open(os.path.join(outdir, "harness.cfg"), "a") as f:
        f.write(f"modes_in_build {args.max_fft_log2 - 10}\n")
        # the prefilter set firmware loads for a bandwidth; the 8 MHz set is the reset value
        if config["bandwidth"] != 8:
            _, half = prefilter_design.design(config["bandwidth"])
            f.write("prefilter " + " ".join(str(value) for value in half) + "\n")
        for key in ("dc_enable", "iq_enable"):
            if key in test:
                f.write(f"{key} {test[key]}\n")
    generated = time.time() - t0
    for stale in ("beats.bin", "status.txt"):
        path = os.path.join(outdir, stale)
        if os.path.exists(path):
            os.remove(path)
    command = [executable, f"+config={os.path.join(outdir, 'harness.cfg')}",
               "+verilator+rand+reset+2", f"+verilator+seed+{config['seed']}"]
    environment = dict(os.environ)
    if args.coverage:
        environment["MSH_COVERAGE_DIR"] = args.coverage
    t1, child0 = time.time(), child_cpu_seconds()
    try:
        with open(os.path.join(outdir, "harness.log"), "w") as f:
            result = subprocess.run(command, stdout=f, stderr=subprocess.STDOUT, cwd=outdir,
                                    timeout=RUN_TIMEOUT_S, env=environment)
        code = result.returncode
    except subprocess.TimeoutExpired:
        code = "timeout"
    simulated = time.time() - t1
    simulated_cpu = child_cpu_seconds() - child0
    t2 = time.time()
    with open(os.path.join(outdir, "harness.log")) as f:
        log = f.read()
    # the two-branch reference follows the run's own acquisition and AGC block timing
    timing = {}
    if test_build(test) == "two" and not test.get("bursts"):
        timing = stimulus.rereference(config, outdir)
    outcome = check.check_run(outdir, config)
    outcome.figures.update({"run_" + key: value for key, value in timing.items()})
    check_power.check_sleep(outdir, config, log, outcome)
    check_duty.check_fft_duty(log, config, outcome)
    mer.judge(outcome)
    if test_build(test) == "two":
        check_branches.check_run(outdir, config, outcome)
    if code != 0:
        failures = [line for line in log.splitlines() if "FAIL" in line or "Error" in line
                    or "Assertion" in line]
        outcome.failures.insert(0, f"harness exit {code}: " + "; ".join(failures[:6]))
    # a run without its counts fails the list, known issue or not
    outcome.coverage_missing = bool(args.coverage) and COVERAGE_WROTE not in log
    if outcome.coverage_missing:
        outcome.fail(f"coverage: the run wrote no counts into {args.coverage}")
    outcome.figures["mer_bound_db"] = test["mer_margin_db"]
    outcome.figures["seconds"] = f"stimulus {generated:.1f}, simulation {simulated:.1f}"
    cpu = time.process_time() - cpu0 + simulated_cpu
    print(f"done {name}: {time.time() - t0:.0f} s (stimulus {generated:.0f}, simulation "
          f"{simulated:.0f}, checks {time.time() - t2:.0f}), {cpu:.0f} s of CPU", flush=True)
    return outcome


def report_groups(tests, outcomes):
    """Worst acquisition and TPS lock per mode over each group of runs."""
    groups = {}
    for test, outcome in zip(tests, outcomes):
        if "group" in test:
            groups.setdefault((test["group"], test["mode"]), []).append(outcome.figures)
    for (group, mode), figures in sorted(groups.items()):
        if any("wake_to_valid_symbols" in f for f in figures):
            wakes = [w for f in figures for w in f.get("wake_to_valid_symbols", [None])]
            worst = max(wakes) if wakes and None not in wakes else "missing"
            print(f"{group} {mode}: {len(figures)} runs, {len(wakes)} wakes, worst first valid "
                  f"beat {worst} symbols after the wake")
            continue
        acquisition = [f.get("acquisition_symbols") for f in figures]
        lock = [f.get("tps_lock_after_acquisition") for f in figures]
        worst = [max(v) if None not in v else "missing" for v in (acquisition, lock)]
        print(f"{group} {mode}: {len(figures)} runs, worst acquisition {worst[0]} symbols, worst "
              f"TPS lock {worst[1]} symbols after acquisition")


def report_cold_starts(tests, outcomes):
    """Acquisition and TPS lock of every cold start, with the first symbols' check."""
    for test, outcome in zip(tests, outcomes):
        if not is_cold_start(test):
            continue
        figures = outcome.figures
        acquisition = figures.get("acquisition_symbols", "missing")
        lock = figures.get("tps_lock_after_acquisition", "missing")
        checked = figures.get("symbols_checked", "none")
        shortfall = figures.get("worst_symbol_shortfall_db", "missing")
        verdict = "passed" if outcome.passed else "failed"
        print(f"cold start {test['name']}: acquisition {acquisition} symbols (target "
              f"{params.COLD_ACQUISITION_SYMBOLS}), TPS lock {lock} symbols after it (target "
              f"{params.COLD_TPS_LOCK_SYMBOLS}), symbols checked {checked}, worst shortfall "
              f"{shortfall} dB, {verdict}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="quick",
                        help="quick, long, all, or a build's list (builds, builds_8k_wide, ...)")
    parser.add_argument("--tests", nargs="*", help="run only these tests")
    parser.add_argument("--build-dir", default=os.environ.get("TOP_BUILD", os.path.join(
        ROOT, "build", "top")))
    parser.add_argument("--filelist", action="append",
                        help="file list of the design, repeatable (default: the default build)")
    parser.add_argument("--two-filelist", action="append",
                        help="file list of the two-branch build, repeatable (default: the "
                             "--filelist set with the default build's list swapped for "
                             "rtl/msh_ofdm_rx_two.f)")
    parser.add_argument("--include", default=os.path.join(ROOT, "include"))
    parser.add_argument("--verilate", default=os.environ.get("VERILATE", "verilator"),
                        help="Verilator command, or a front end that takes its options")
    parser.add_argument("--adc-w", type=int, default=12)
    parser.add_argument("--max-fft-log2", type=int, default=13)
    parser.add_argument("--jobs", type=int, default=available_cpus())
    parser.add_argument("--parallel", type=int, default=available_cpus(),
                        help="tests run at once")
    parser.add_argument("--no-self-check", action="store_true")
    parser.add_argument("--coverage", metavar="DIR",
                        help="build with line, branch and cover-point counters; every run writes "
                             "its own file into DIR")
    args = parser.parse_args()
    args.filelist = [os.path.abspath(f) for f in args.filelist or [
        os.path.join(ROOT, "rtl", "msh_ofdm_rx.f"),
        os.path.join(ROOT, "dv", "models", "msh_sram_models.f")]]
    default_list = os.path.join(ROOT, "rtl", "msh_ofdm_rx.f")
    args.two_filelist = [os.path.abspath(f) for f in args.two_filelist or [
        os.path.join(ROOT, "rtl", "msh_ofdm_rx_two.f") if f == default_list else f
        for f in args.filelist]]
    args.include = os.path.abspath(args.include)
    if args.coverage:
        args.coverage = os.path.abspath(args.coverage)
        os.makedirs(args.coverage, exist_ok=True)
    args.ce_w = build_define(args.filelist, "MSH_CE_W", params.DEFAULT_CE_W)
    # the reference and the harness take the ADC width and largest mode from the options
    for name, value in (("MSH_ADC_W", args.adc_w), ("MSH_MAX_FFT_LOG2", args.max_fft_log2)):
        if build_define(args.filelist, name, value) != value:
            print(f"FAIL the file lists define {name} other than the option's {value}")
            return 1
    print(f"build: ADC {args.adc_w} bits, channel estimates {args.ce_w} bits, MER bound "
          f"{params.mer_margin_db(args.ce_w)} dB below the reference", flush=True)
    args.build_dir = os.path.abspath(args.build_dir)
    os.makedirs(args.build_dir, exist_ok=True)

    with open(os.path.join(HERE, "top_tests.json")) as f:
        lists = json.load(f)
    tests = lists["quick"] + lists["long"] if args.list == "all" else lists[args.list]
    for test in tests:
        covered = test.get("known_check")
        if covered is not None and (not test.get("known_issue") or not isinstance(covered, list)
                                    or not covered):
            print(f"FAIL {test['name']}: known_check must list check names beside a known_issue")
            return 1

    if args.tests:
        tests = [t for t in tests if t["name"] in args.tests]
        if not tests:
            print("FAIL no test matches", args.tests)
            return 1

    largest = {11: "2K", 12: "4K", 13: "8K"}[args.max_fft_log2]
    order = ["2K", "4K", "8K"]
    fitting = [t for t in tests if order.index(t["mode"]) <= order.index(largest)]
    for test in tests:
        if test not in fitting:
            print(f"SKIP {test['name']}: {test['mode']} is above this build's {largest} maximum")
    tests = fitting

    passed, failed = 0, 0
    if not args.no_self_check:
        for name, ok, figure in selfcheck.run():
            print(f"{'PASS' if ok else 'FAIL'} model: {name} ({figure})", flush=True)
            passed, failed = passed + ok, failed + (not ok)

    # each build is made only when a test of the list runs on it
    executables = {}
    if any(test_build(t) == "one" or t.get("equal_to_one") for t in tests):
        executables["one"] = build(args)
    if any(test_build(t) == "two" for t in tests):
        if build_define(args.two_filelist, "MSH_ANTENNAS", 1) != 2:
            print("FAIL the two-branch file lists do not define MSH_ANTENNAS=2")
            executables["two"] = None
        else:
            executables["two"] = build(args, args.two_filelist, antennas=2)
    known = 0
    if None in executables.values():
        # a failed build fails the run, whatever the tests' known issues
        failed += sum(1 for e in executables.values() if e is None)
    if not executables or all(e is None for e in executables.values()):
        outcomes = []
        for _ in tests:
            outcome = check.Outcome()
            outcome.fail("harness did not build")
            outcomes.append(outcome)
    else:
        outcomes = run_all(tests, executables, args, JobSlots(args.parallel))
    # a check listed as a known issue for every test fails only the tests it alone fails
    waived = lists.get("known_checks", {})
    for test, outcome in zip(tests, outcomes):
        issue = test.get("known_issue")
        checks = {check_name(line) for line in outcome.failures}
        if not issue and outcome.failures and checks <= waived.keys():
            issue = "; ".join(f"{name}: {waived[name]}" for name in sorted(checks))
        # a test's known issue covers only the checks it lists, where it lists them
        uncovered = sorted(checks - set(test.get("known_check", checks)))
        figures = {k: v for k, v in outcome.figures.items() if k != "per_symbol"}
        if outcome.passed:
            verdict = "PASS"
            passed += 1
        elif issue and not uncovered and not getattr(outcome, "coverage_missing", False):
            verdict = "KNOWN FAIL"
            known += 1
        else:
            verdict = "FAIL"
            failed += 1
        print(f"{verdict} {test['name']}: {figures}", flush=True)
        if issue:
            print(f"    listed known issue: {issue}")
        if issue and uncovered:
            print(f"    checks the known issue does not cover: {'; '.join(uncovered)}")
        for line in outcome.failures[:8]:
            print("    " + line)
    report_groups(tests, outcomes)
    report_cold_starts(tests, outcomes)
    if known:
        print(f"{known} tests failed as listed known issues")
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
