#!/usr/bin/env python3
"""Top-level tests on the netlist: the stimulus, harness and model checks of the RTL runs, with the
simulator command given on the command line in place of the verilated harness."""

import argparse
import os
import stat
import sys
import time

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.abspath(os.path.join(HERE, "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "top"))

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

    failed = 0
    for test in tests:
        start = time.time()
        outcome = run_top.run_test(test, launcher, args)
        skipped = [CHECKER_LINES[line] for line in outcome.failures if line in CHECKER_LINES]
        outcome.failures = [line for line in outcome.failures if line not in CHECKER_LINES]
        figures = {k: v for k, v in outcome.figures.items() if k != "per_symbol"}
        verdict = "PASS" if outcome.passed else "FAIL"
        failed += not outcome.passed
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
    print(f"{len(tests) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
