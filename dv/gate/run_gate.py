#!/usr/bin/env python3
"""Top-level tests on the netlist: the stimulus, harness and model checks of the RTL runs, with the
simulator command given on the command line in place of the verilated harness. Each test also runs
on the RTL in the verilated harness, and the netlist run's output must match it beat for beat."""

import argparse
import os
import stat
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))

import compare_rtl  # noqa: E402
import run_top  # noqa: E402

# Lines that only the checkers bound into the RTL print; the netlist has none
CHECKER_LINES = {
    "fft duty: no closing line from the top's duty checker": "the FFT duty line",
    "no 'power check' line from the top's checker": "the off-time power line",
}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--simulate", required=True,
                        help="simulator command that builds and runs the netlist testbench; "
                             "the harness's plusargs are appended")
    parser.add_argument("--tests", nargs="+", default=["t2k_g4_ra"])
    parser.add_argument("--list", default="all", help="list the tests are taken from")
    parser.add_argument("--build-dir", required=True)
    parser.add_argument("--filelist", default=os.path.join(ROOT, "rtl", "msh_ofdm_rx.f"),
                        help="file list of the synthesized build, for its options")
    parser.add_argument("--timeout", type=int, default=run_top.RUN_TIMEOUT_S,
                        help="seconds a test may simulate")
    parser.add_argument("--rtl-filelist", action="append", required=True,
                        help="file list of the RTL the netlist runs are compared with, repeatable")
    parser.add_argument("--verilate", default="verilator",
                        help="Verilator command for the RTL harness build")
    parser.add_argument("--jobs", type=int, default=2, help="compiler jobs of the RTL build")
    args = parser.parse_args()

    args.build_dir = os.path.abspath(args.build_dir)
    os.makedirs(args.build_dir, exist_ok=True)
    filelists = [os.path.abspath(args.filelist)]
    args.adc_w = run_top.build_define(filelists, "MSH_ADC_W", 12)
    args.max_fft_log2 = run_top.build_define(filelists, "MSH_MAX_FFT_LOG2", 13)
    args.ce_w = run_top.build_define(filelists, "MSH_CE_W", run_top.params.DEFAULT_CE_W)
    run_top.RUN_TIMEOUT_S = args.timeout
    # a netlist run writes no coverage counts
    args.coverage = None

    # the harness runs each test as one executable, so the command goes into a launcher
    launcher = os.path.join(args.build_dir, "simulate.sh")
    with open(launcher, "w") as f:
        f.write("#!/bin/sh\nexec " + args.simulate + ' "$@"\n')
    os.chmod(launcher, os.stat(launcher).st_mode | stat.S_IXUSR)
    print("simulate:", args.simulate, flush=True)

    with open(os.path.join(ROOT, "dv", "top", "top_tests.json")) as f:
        lists = run_top.json.load(f)
    tests = lists["quick"] + lists["long"] if args.list == "all" else lists[args.list]
    tests = [t for t in tests if t["name"] in args.tests]
    missing = set(args.tests) - {t["name"] for t in tests}
    if missing:
        print("FAIL no such test:", " ".join(sorted(missing)))
        return 1

    rtl_args, rtl_executable = build_rtl(args)
    failed = 0
    for test in tests:
        rtl_outcome = run_top.run_test(test, rtl_executable, rtl_args) if rtl_executable else None
        start = time.time()
        outcome = run_top.run_test(test, launcher, args)
        skipped = [CHECKER_LINES[line] for line in outcome.failures if line in CHECKER_LINES]
        outcome.failures = [line for line in outcome.failures if line not in CHECKER_LINES]
        figures = {k: v for k, v in outcome.figures.items() if k != "per_symbol"}
        verdict = "PASS" if outcome.passed else "FAIL"
        print(f"{verdict} {test['name']} on the netlist ({time.time() - start:.0f} s): {figures}",
              flush=True)
        for line in outcome.failures[:12]:
            print("    " + line)
        for name in skipped:
            print(f"    not checked: {name}, which comes from a checker bound into the RTL")
        log = os.path.join(args.build_dir, test["name"], "harness.log")
        with open(log) as f:
            for line in f:
                if line.startswith("x-check:") or line.startswith("harness:"):
                    print("    " + line.rstrip())
        # a test passes when its netlist run passes its checks and matches its RTL run
        matched = compare_with_rtl(test, rtl_outcome, rtl_args, args)
        failed += not (outcome.passed and matched)
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


def build_rtl(args):
    """The verilated harness of the RTL runs, built once into the rtl folder of the netlist runs;
    None in place of the executable when the build fails."""
    rtl_args = argparse.Namespace(**vars(args))
    rtl_args.build_dir = os.path.join(args.build_dir, "rtl")
    rtl_args.filelist = [os.path.abspath(f) for f in args.rtl_filelist]
    rtl_args.include = os.path.join(ROOT, "include")
    os.makedirs(rtl_args.build_dir, exist_ok=True)
    for name in ("MSH_ADC_W", "MSH_MAX_FFT_LOG2"):
        if run_top.build_define(rtl_args.filelist, name, None) != run_top.build_define(
                [os.path.abspath(args.filelist)], name, None):
            print(f"FAIL the RTL file lists define {name} other than the netlist's build")
            return rtl_args, None
    return rtl_args, run_top.build(rtl_args)


def compare_with_rtl(test, rtl_outcome, rtl_args, args):
    """The test's RTL run against its netlist run; True when their outputs are identical."""
    name = test["name"]
    if rtl_outcome is None:
        print(f"FAIL {name} against the RTL: no RTL run, the RTL harness did not build")
        return False
    verdict = "passed" if rtl_outcome.passed else "failed " + "; ".join(rtl_outcome.failures[:3])
    print(f"    the RTL run {verdict} (the top-level tests' checks, for information)")
    problems = compare_rtl.compare_runs(os.path.join(rtl_args.build_dir, name),
                                        os.path.join(args.build_dir, name))
    if problems:
        print(f"FAIL {name} against the RTL: the netlist run differs from the RTL run")
    else:
        print(f"PASS {name} against the RTL: every beat, status line and harness note matches")
    for line in problems:
        print("    " + line)
    return not problems


if __name__ == "__main__":
    sys.exit(main())
