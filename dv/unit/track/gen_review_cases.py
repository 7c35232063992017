"""Writes two probe scripts of the tracking unit: a lock-loss count lowered in mid-fade and a
carrier stream of zeros in tracking."""

import argparse

import numpy as np

import gen_track_cases as g


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--probe", choices=["count", "zero"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ce-w", type=int, default=12)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    s = g.Script(rng, args.ce_w)
    cp_2k = g.make_cp_list(rng, 1705, 45)
    lock_loss = 8 if args.probe == "count" else 3
    case = g.Case(s, 0, 1705, 7, cp_2k, 64, 0x28, 2, lock_loss=lock_loss)
    s.add("run", 1)
    s.add("expect_acq_start")
    case.acq_done(0, 123456, 0.02)
    case.pair(20, 9, 40, 17)
    s.add("expect_state", g.STATE["track"])
    if args.probe == "count":
        # four measured low symbols, then the count is lowered to 3
        s.add("low_symbols", 5)
        s.add("set_lock_loss_count", 3)
        s.add("low_symbols", 20)
    else:
        s.add("zero_symbols", 12)
    s.add("expect_state", g.STATE["acquire"])
    s.add("end")
    with open(args.out, "w") as handle:
        handle.write("\n".join(s.lines) + "\n")


if __name__ == "__main__":
    main()
