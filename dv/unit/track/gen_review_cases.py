"""Writes two probe scripts of the tracking unit: a lock-loss count lowered in mid-fade and a
carrier stream of zeros in tracking."""

import argparse

import numpy as np

import gen_track_cases as g


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--probe", choices=["count", "zero", "race"], required=True)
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
    if args.probe == "race":
        # seven boundaries after the search starts, the pair back to back, and the eighth
        # boundary in the clock in which the state machine takes the result
        n = g.tm.fft_size(0)
        channel = g.tm.two_path_channel(rng, 1705 + 2 * g.tm.SEARCH_SPAN, n)
        walk_a = case.search_walk(8, 20, channel)
        walk_b = case.search_walk(9, 20, channel)
        s.add("boundary")
        s.add("boundaries", 7)
        case.symbol(40, 17, walk_a)
        case.symbol(41, 17, walk_b)
        s.add("race_boundary")
        s.add("expect_state", g.STATE["track"])
        s.add("expect_events", 1, 0, 0, 0)
        s.add("end")
        with open(args.out, "w") as handle:
            handle.write("\n".join(s.lines) + "\n")
        return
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
