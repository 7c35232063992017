#!/usr/bin/env python3
"""A netlist run against the RTL run of the same test, beat for beat: every record of beats.bin
(clock stamp, tdata, tuser, tlast, segment markers), every clock-stamped line of status.txt (APB
reads, interrupt checks) and the harness's clock-stamped notes and closing line. The interface has
no tkeep, so there is no keep field to compare.

As a command: compare two run folders, or --self-test a run folder against altered copies of its
files, each of which must be caught."""

import argparse
import filecmp
import os
import re
import shutil
import sys
import tempfile

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), ".."))
from model import beat  # noqa: E402

# Harness lines with a clock stamp, and its closing line; the rest of a log is the simulator's
HARNESS_LINE = re.compile(r"^(FAIL )?@\d+: |^harness: ")


def read_records(path):
    """Raw records of beats.bin, in the layout check.read_beats reads: clock, tdata, and the flags
    above tuser. read_beats keeps only a symbol's first clock, so the records are read whole."""
    return np.fromfile(path, dtype=np.uint64).reshape(-1, 3)


def record_fields(record):
    """Named fields of one record, in the order a difference is reported."""
    clock, data, word = (int(value) for value in record)
    flags = word >> beat.RECORD_FLAGS_LOW
    user = word & beat.RECORD_USER_MASK
    segment = flags & beat.SEGMENT_FLAG
    fields = {"record": "segment marker" if segment else "beat", "clock": clock}
    if segment:
        fields["segment kind"] = flags & 0xFF
        return fields
    fields["tlast"] = flags & beat.LAST_FLAG
    fields["other flags"] = flags & ~beat.LAST_FLAG
    for name, low, width in beat.DATA_FIELDS:
        fields["tdata." + name] = beat.extract(data, low, width)
    for name, low, width in beat.USER_FIELDS:
        fields["tuser." + name] = beat.extract(user, low, width)
    return fields


def compare_beats(rtl_path, net_path):
    """Lines that describe the differences of two beats.bin files; none when identical."""
    missing = [path for path in (rtl_path, net_path) if not os.path.isfile(path)]
    if missing:
        return ["beats: no file " + " ".join(missing)]
    rtl, net = read_records(rtl_path), read_records(net_path)
    if len(rtl) == 0:
        return ["beats: the RTL run wrote no record, so there is nothing to compare"]
    common = min(len(rtl), len(net))
    differing = np.flatnonzero((rtl[:common] != net[:common]).any(axis=1))
    count = len(differing) + abs(len(rtl) - len(net))
    if count == 0:
        return []
    lines = [f"beats: {count} of {max(len(rtl), len(net))} records differ (RTL {len(rtl)}, "
             f"netlist {len(net)})"]
    first = int(differing[0]) if len(differing) else common
    ordinal = sum(1 for r in rtl[:first]
                  if not (int(r[2]) >> beat.RECORD_FLAGS_LOW) & beat.SEGMENT_FLAG)
    if first >= common:
        longer, name = (rtl, "RTL") if len(rtl) > len(net) else (net, "netlist")
        extra = record_fields(longer[first])
        lines.append(f"beats: first difference at record {first} (beat {ordinal}): only the {name} "
                     f"run has it, a {extra['record']} at clock {extra['clock']}")
        return lines
    a, b = record_fields(rtl[first]), record_fields(net[first])
    for name in dict.fromkeys(list(a) + list(b)):
        if a.get(name) != b.get(name):
            lines.append(f"beats: first difference at record {first} (beat {ordinal}), clock "
                         f"{a['clock']}: {name} RTL {fmt(name, a)} netlist {fmt(name, b)}")
            break
    for name, records in (("RTL    ", rtl), ("netlist", net)):
        clock, data, word = (int(value) for value in records[first])
        lines.append(f"beats: {name} {data:016x} {word:016x} at clock {clock}")
    return lines


def fmt(name, fields):
    """A field's value: clocks in decimal, the other numbers in hexadecimal."""
    value = fields.get(name)
    if value is None:
        return "none"
    return f"{value:#x}" if isinstance(value, int) and name != "clock" else str(value)


def compare_lines(rtl_lines, net_lines, what):
    """Lines that describe the differences of two lists of clock-stamped lines; none when equal."""
    count = sum(a != b for a, b in zip(rtl_lines, net_lines)) + abs(len(rtl_lines) - len(net_lines))
    if count == 0:
        return []
    first = next((i for i, (a, b) in enumerate(zip(rtl_lines, net_lines)) if a != b),
                 min(len(rtl_lines), len(net_lines)))
    at = lambda lines: repr(lines[first]) if first < len(lines) else "no line"  # noqa: E731
    return [f"{what}: {count} of {max(len(rtl_lines), len(net_lines))} lines differ (RTL "
            f"{len(rtl_lines)}, netlist {len(net_lines)}); first at line {first + 1}: RTL "
            f"{at(rtl_lines)}, netlist {at(net_lines)}"]


def read_lines(path, keep=None):
    if not os.path.isfile(path):
        return None
    with open(path, errors="replace") as f:
        return [line.rstrip("\n") for line in f if keep is None or keep.match(line)]


def compare_runs(rtl_dir, net_dir):
    """Every difference between the outputs of two runs of one test; an empty list when they are
    identical. A missing or empty file is a difference, never a pass."""
    problems = []
    stimuli = [os.path.join(d, "adc.f32") for d in (rtl_dir, net_dir)]
    if not all(map(os.path.isfile, stimuli)) or not filecmp.cmp(*stimuli, shallow=False):
        problems.append("stimulus: adc.f32 missing or different, so the runs are not of one input")
    # the configurations name their own folders, and otherwise must match line for line
    configs = [read_lines(os.path.join(d, "harness.cfg")) for d in (rtl_dir, net_dir)]
    if None not in configs:
        configs = [[line.replace(d, "RUN") for line in c] for c, d in zip(configs, (rtl_dir,
                                                                                 net_dir))]
    if None in configs or configs[0] != configs[1]:
        problems.append("stimulus: harness.cfg missing or different beyond its folder")
    problems += compare_beats(os.path.join(rtl_dir, "beats.bin"),
                              os.path.join(net_dir, "beats.bin"))
    for name, keep in (("status.txt", None), ("harness.log", HARNESS_LINE)):
        lines = [read_lines(os.path.join(d, name), keep) for d in (rtl_dir, net_dir)]
        if None in lines or not all(lines):
            problems.append(f"{name}: missing or without a line in a run")
        else:
            problems += compare_lines(lines[0], lines[1], name)
    return problems


def alter(src, dst, kind):
    """A copy of run folder src in dst with one planted difference."""
    shutil.copytree(src, dst)
    config = os.path.join(dst, "harness.cfg")
    with open(config) as f:
        text = f.read().replace(src, dst)
    with open(config, "w") as f:
        f.write(text)
    beats = os.path.join(dst, "beats.bin")
    records = read_records(beats).copy()
    flags = records[:, 2] >> np.uint64(beat.RECORD_FLAGS_LOW)
    beat_records = np.flatnonzero(flags & np.uint64(beat.SEGMENT_FLAG) == 0)
    middle = int(beat_records[len(beat_records) // 2])
    if kind == "tdata bit":
        # bit 1 of csi
        records[middle][1] ^= np.uint64(1 << (beat.DATA["csi"][0] + 1))
    elif kind == "clock stamp":
        records[middle][0] += np.uint64(1)
    elif kind == "tlast":
        records[middle][2] ^= np.uint64(beat.LAST_FLAG << beat.RECORD_FLAGS_LOW)
    elif kind == "dropped beat":
        records = np.delete(records, middle, axis=0)
    elif kind == "harness note":
        path = os.path.join(dst, "harness.log")
        lines = read_lines(path)
        note = next(i for i, line in enumerate(lines) if HARNESS_LINE.match(line))
        lines[note] = lines[note].replace("@", "@1", 1)
        with open(path, "w") as f:
            f.write("\n".join(lines) + "\n")
    elif kind == "status line":
        path = os.path.join(dst, "status.txt")
        lines = read_lines(path)
        lines[len(lines) // 2] += "0"
        with open(path, "w") as f:
            f.write("\n".join(lines) + "\n")
    records.tofile(beats)


def self_test(run_dir):
    """The run against itself must be identical, and each altered copy must be caught."""
    failed = 0
    problems = compare_runs(run_dir, run_dir)
    print(f"{'PASS' if not problems else 'FAIL'} self-test: a run against itself, "
          f"{len(problems)} differences")
    failed += bool(problems)
    expected = {"tdata bit": "tdata.csi", "clock stamp": "clock", "tlast": "tlast",
                "dropped beat": "records differ", "status line": "status.txt",
                "harness note": "harness.log"}
    with tempfile.TemporaryDirectory() as scratch:
        for kind, sign in expected.items():
            copy = os.path.join(scratch, kind.replace(" ", "_"))
            alter(run_dir, copy, kind)
            problems = compare_runs(run_dir, copy)
            caught = any(sign in line for line in problems)
            print(f"{'PASS' if caught else 'FAIL'} self-test: altered {kind} caught")
            for line in problems:
                print("    " + line)
            failed += not caught
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("rtl_dir", help="folder of the RTL run")
    parser.add_argument("net_dir", nargs="?", help="folder of the run compared with it")
    parser.add_argument("--self-test", action="store_true",
                        help="compare rtl_dir with altered copies of itself in a scratch folder")
    args = parser.parse_args()
    if args.self_test:
        return 1 if self_test(os.path.abspath(args.rtl_dir)) else 0
    if not args.net_dir:
        parser.error("a second run folder is needed")
    problems = compare_runs(os.path.abspath(args.rtl_dir), os.path.abspath(args.net_dir))
    for line in problems:
        print(line)
    print("identical" if not problems else "FAIL the runs differ")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
