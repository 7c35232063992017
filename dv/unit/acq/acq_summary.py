#!/usr/bin/env python3
"""Summary of an acquisition run: worst figures, and the timing and offset bias of one-path cases."""

import glob
import os
import re
import sys

TIMING_BIAS_LIMIT = 0.5
CFO_BIAS_LIMIT = 0.005


def main():
    folder = sys.argv[1]
    rows = []
    for path in sorted(glob.glob(os.path.join(folder, "*.log"))):
        with open(path) as handle:
            for line in handle:
                if line.startswith("RESULT") and " done " in line:
                    fields = dict(re.findall(r"(\w+)=(-?[\d.]+)", line))
                    rows.append((line.split()[1], int(fields["timing_error"]),
                                 int(fields["cfo_error"]) / 65536, float(fields["symbols"])))
    if not rows:
        print(f"no results in {folder}")
        return 1
    cold = [row for row in rows if "warm" not in row[0]]
    print(f"SUMMARY {len(cold)} cold results: at most {max(r[3] for r in cold):.2f} symbols, "
          f"timing error at most {max(abs(r[1]) for r in cold)} samples, offset error at most "
          f"{max(abs(r[2]) for r in cold):.4f} carrier")
    one_path = [row for row in rows if row[0].startswith("awgn")]
    if not one_path:
        return 0
    timing_bias = sum(r[1] for r in one_path) / len(one_path)
    cfo_bias = sum(r[2] for r in one_path) / len(one_path)
    print(f"SUMMARY one-path bias over {len(one_path)} results: timing {timing_bias:+.2f} samples, "
          f"offset {cfo_bias:+.4f} carrier")
    if abs(timing_bias) > TIMING_BIAS_LIMIT or abs(cfo_bias) > CFO_BIAS_LIMIT:
        print("FAIL bias beyond its limit")
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
