#!/usr/bin/env python3
"""Summary of the rural or strong-echo set: counts per build and condition, and every failure with
its stimulus, the expected and seen mode, guard and time, and the checks it failed.

Usage: acq_rural_summary.py JOB_LIST CASE_FOLDER LOG_FOLDER [KNOWN_LIST [SET]]. The job list names
each run as a build and a case, and its log is LOG_FOLDER_<build>/<case>.log. A run with no
log, no result line or no PASS line fails. A case of the known list (case, then the check it
fails) whose one failed check and one missed limit are that check is a known failure, which is
reported and does not fail the summary."""

import os
import re
import sys

MODE_NAMES = ("2K", "4K", "8K")
GUARD_NAMES = ("1/32", "1/16", "1/8", "1/4")


def case_args(folder, name):
    with open(os.path.join(folder, name + ".args")) as handle:
        return dict(item[1:].split("=", 1) for item in handle.read().split())


def run_outcome(path, name):
    """(passed, seen, errors) of one log: seen is the result line's fields, or None."""
    if not os.path.exists(path):
        return False, None, ["no log"]
    with open(path, errors="replace") as handle:
        lines = handle.read().splitlines()
    seen = None
    errors = []
    for line in lines:
        if line.startswith(f"RESULT {name} "):
            seen = dict(re.findall(r"(\w+)=(-?[\d.]+)", line))
            seen["outcome"] = line.split()[2]
        elif "Assertion failed" in line or "%Fatal" in line:
            errors.append(line.split(f"{name}: ", 1)[-1].strip())
    passed = f"PASS {name}" in lines
    if not passed and not errors:
        errors = [lines[-1] if lines else "empty log"]
    return passed, seen, errors


def missed_limits(seen, args):
    """Every limit a result misses. The testbench stops at the first check that fails, so the
    summary reads the others from the result line."""
    if seen is None or seen["outcome"] != "done":
        return []
    missed = []
    if seen["mode"] != args["exp_mode"]:
        missed.append("mode")
    if seen["guard"] != args["exp_guard"]:
        missed.append("guard")
    if not -int(args["tol_early"]) <= int(seen["timing_error"]) <= int(args["tol_time"]):
        missed.append("coarse timing")
    if abs(int(seen["cfo_error"])) > int(args["tol_cfo"]):
        missed.append("fractional offset")
    if int(seen["samples"]) > int(args["budget"]):
        missed.append("acquisition budget")
    return missed


def stimulus(name, args):
    mode = MODE_NAMES[int(args["exp_mode"])]
    guard = GUARD_NAMES[int(args["exp_guard"])]
    if args["channel"] == "echo":
        return (f"seed {args['seed']}, {mode} GI {guard}, echo {args['echo_gain']} at "
                f"{args['echo_delay']} samples ({args['echo_share']}%), phase "
                f"{args['echo_phase']} deg, {float(args['snr_db']):.1f} dB, offset "
                f"{float(args['offset']):+.3f}, {float(args['ppm']):+.1f} ppm")
    return (f"seed {args['seed']}, {mode} GI {guard}, {args['channel']} channel, "
            f"{float(args['snr_db']):.0f} dB, offset {float(args['offset']):+.3f}, "
            f"{float(args['ppm']):+.0f} ppm")


def seen_text(seen, args):
    symbol = int(args["symbol"])
    if seen is None:
        return f"no result in {int(args['count']) / symbol:.1f} symbols"
    if seen["outcome"] != "done":
        return f"fail after {int(seen['samples']) / symbol:.2f} symbols"
    return (f"{MODE_NAMES[int(seen['mode'])]} GI {GUARD_NAMES[int(seen['guard'])]} at "
            f"{float(seen['symbols']):.2f} symbols, timing error {seen['timing_error']} "
            f"(limits -{args['tol_early']} to +{args['tol_time']}), offset error "
            f"{int(seen['cfo_error']) / 65536:+.4f} (limit {int(args['tol_cfo']) / 65536:.4f})")


def known_failures(path):
    """Case name -> the limits it is known to miss, the failed check first (a wrong guard also
    misses the timing limit, for example)."""
    known = {}
    if path is None:
        return known
    with open(path) as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                name, checks = line.split(None, 1)
                known[name] = [check.strip() for check in checks.split(",")]
    return known


def main():
    job_list, case_folder, log_folder = sys.argv[1:4]
    known = known_failures(sys.argv[4] if len(sys.argv) > 4 else None)
    label = sys.argv[5] if len(sys.argv) > 5 else "rural"
    known_lines = []
    with open(job_list) as handle:
        jobs = [line.split() for line in handle if line.strip()]
    totals = {}
    groups = {}
    failures = []
    for build, name in jobs:
        args = case_args(case_folder, name)
        passed, seen, errors = run_outcome(
            os.path.join(f"{log_folder}_{build}", name + ".log"), name)
        group = (build, name.rsplit("_", 1)[0])
        for key, table in ((build, totals), (group, groups)):
            count = table.setdefault(key, [0, 0])
            count[0] += 1
            count[1] += passed
        missed = missed_limits(seen, args)
        if not passed and name in known and errors == known[name][:1] and missed == known[name]:
            known_lines.append(f"KNOWN FAIL {build} {name} ({stimulus(name, args)}): "
                              f"seen {seen_text(seen, args)}; failed: {', '.join(known[name])}")
            totals[build].append(name)
        elif not passed:
            expected = (f"{MODE_NAMES[int(args['exp_mode'])]} GI "
                        f"{GUARD_NAMES[int(args['exp_guard'])]} within "
                        f"{int(args['budget']) // int(args['symbol'])} symbols")
            failures.append(f"FAIL {build} {name} ({stimulus(name, args)}): expected {expected}, "
                            f"seen {seen_text(seen, args)}; failed: {', '.join(errors)}; "
                            f"limits missed: {', '.join(missed) or 'none'}")
    for (build, group), (cases, passed) in sorted(groups.items()):
        print(f"GROUP {build} {group}: {passed} of {cases} passed")
    for line in known_lines + failures:
        print(line)
    for build, (cases, passed, *known_names) in sorted(totals.items()):
        print(f"SUMMARY {label} {build} build: {cases} cases, {passed} passed, "
              f"{len(known_names)} known failures, {cases - passed - len(known_names)} failed")
    return 1 if failures or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
