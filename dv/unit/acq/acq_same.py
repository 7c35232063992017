#!/usr/bin/env python3
"""Compare the two-branch build's results of one-branch cases with the one-branch build's.

Usage: acq_same.py SAME_LIST TWO_LOG_FOLDER ONE_LOG_FOLDER. Each line of SAME_LIST names a case of
the two-branch run and the one-branch case it copies. Their RESULT and WARM lines must agree
field by field, apart from the case name."""

import os
import sys


def lines(folder, name):
    path = os.path.join(folder, name + ".log")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return [line.split(None, 2)[2].strip() for line in handle
                if line.startswith(("RESULT ", "WARM ")) and len(line.split()) > 2]


def main():
    same_list, two_folder, one_folder = sys.argv[1:4]
    failed = 0
    with open(same_list) as handle:
        pairs = [line.split() for line in handle if line.strip()]
    for two_name, one_name in pairs:
        two = lines(two_folder, two_name)
        one = lines(one_folder, one_name)
        if not two or not one:
            print(f"FAIL same {two_name}: no result lines to compare")
            failed = 1
        elif two != one:
            print(f"FAIL same {two_name}: {two} against {one_name}: {one}")
            failed = 1
        else:
            print(f"SAME {two_name} {one_name}: {len(two)} lines agree")
    return failed


if __name__ == "__main__":
    sys.exit(main())
