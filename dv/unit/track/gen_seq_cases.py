"""Writes the carrier sequencer test script: layout, FFT banks and expected carriers."""

import argparse

import numpy as np

import track_model as tm

CP_MAP_DEPTH = 512
TPS_MAP_DEPTH = 128


def ascending_list(rng, k_active, count):
    """Made-up ascending list with both band edges and a run of neighbours."""
    picks = set(rng.choice(np.arange(1, k_active - 4), size=count - 5, replace=False).tolist())
    run = int(rng.integers(10, k_active - 10))
    picks.update({0, k_active - 1, run, run + 1, run + 2})
    return sorted(picks)[:count]


def make_layout(rng):
    carriers = {0: 1705, 1: 3409, 2: 6817}
    cp_lists = {0: ascending_list(rng, 1705, 45), 1: ascending_list(rng, 3409, 89),
                2: ascending_list(rng, 6817, 177)}
    tps_lists = {0: ascending_list(rng, 1705, 17), 1: ascending_list(rng, 3409, 34),
                 2: ascending_list(rng, 6817, 68)}
    cp_bases = {0: 3, 1: 60, 2: 300}
    tps_bases = {0: 0, 1: 20, 2: 57}
    return tm.Layout(carriers, cp_lists, tps_lists, cp_bases, tps_bases, 0x002D, 0xACE1)


def random_bank(rng, n):
    scale = rng.choice([200, 2000, 20000], size=n, p=[0.3, 0.5, 0.2])
    re = np.clip(np.round(rng.normal(size=n) * scale), -32768, 32767).astype(int)
    im = np.clip(np.round(rng.normal(size=n) * scale), -32768, 32767).astype(int)
    return [complex(a, b) for a, b in zip(re, im)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--ce-w", type=int, default=12)
    parser.add_argument("--branches", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    layout = make_layout(rng)

    # mode guard search offset pilot_phase count exponent frame_valid frame_offset reset_after
    plan = [
        (0, 0, 1, 0, 0, 5, 7, 0, 0, -1),
        (0, 3, 0, 0, 1, 6, 3, 0, 0, -1),
        (0, 2, 0, 20, 0, 7, 10, 0, 0, -1),
        (0, 1, 0, -20, 2, 8, 5, 1, 13, -1),
        (0, 0, 0, 64, 3, 9, 8, 0, 0, -1),
        (0, 0, 0, -64, 0, 10, 0, 0, 0, -1),
        (2, 0, 1, 0, 0, 11, 8, 0, 0, -1),
        (2, 0, 0, 20, 2, 12, 12, 1, 100, -1),
        (1, 3, 0, -64, 3, 13, 9, 1, 271, -1),
        (1, 1, 1, 0, 1, 14, 20, 0, 0, -1),
    ]
    # offset 21 at GI 1/32 across the count wrap, with one dropped symbol
    for count in (268, 269, 270, 271, 0, 1, 3, 4):
        plan.append((0, 0, 0, 21, 1, count, 7, 1, 200, -1))
    # reset in mid-walk, then a drain started in the first cycle after reset
    plan.append((0, 0, 0, 21, 1, 5, 7, 0, 0, 600))
    plan.append((0, 0, 0, 21, 1, 6, 7, 0, 0, -1))
    plan.append((0, 0, 0, 21, 1, 7, 7, 0, 0, -1))
    plan.append((0, 3, 0, -63, 2, 8, 6, 0, 0, -1))
    plan.append((0, 3, 0, -63, 2, 9, 6, 0, 0, -1))

    phase = tm.OffsetPhase()
    lines = []
    lines.append(" ".join(str(layout.carriers[m]) for m in range(3)))
    lines.append(" ".join(f"{layout.cp_bases[m]} {len(layout.cp_lists[m])}" for m in range(3)))
    lines.append(" ".join(f"{layout.tps_bases[m]} {len(layout.tps_lists[m])}" for m in range(3)))
    lines.append(f"{layout.poly} {layout.seed}")
    lines.append(" ".join(str(v) for v in layout.cp_map(CP_MAP_DEPTH)))
    lines.append(" ".join(str(v) for v in layout.tps_map(TPS_MAP_DEPTH)))
    lines.append(str(len(plan)))
    after_reset = True
    for number, entry in enumerate(plan):
        mode, guard, search, offset, pilot, count, exponent, fvalid, foffset, reset_after = entry
        n = tm.fft_size(mode)
        banks = [random_bank(rng, n)]
        exponents = [exponent]
        captures = [1]
        if args.branches > 1:
            # the other lanes: their own data and exponent, capture flags and weights
            for _ in range(1, args.branches):
                banks.append(random_bank(rng, n))
                exponents.append(int(rng.integers(0, 21)))
            captures = [1] * args.branches
            if number % 4 == 1:
                captures[number // 4 % args.branches] = 0
            weights = [int(rng.choice([0, 0x8000, 0x4000, 0x0CCD, 1, int(rng.integers(0, 0x8001))]))
                       for _ in range(args.branches)]
            # the first drain after reset has the reset weights
            if after_reset:
                weights = [0x8000] * args.branches
        turns = phase.step(search, count, 0 if search else offset, guard)
        carriers, groups = tm.branch_walks(banks, exponents, captures, mode, guard, search, offset,
                                           pilot, count, layout, turns, args.ce_w)
        known, sym_in_frame, frame = tm.frame_position(count, fvalid, foffset)
        tolerance = 0 if turns == 0.0 else 1
        win_pos = int(rng.integers(0, 65536))
        delay = int(rng.integers(0, 7))
        exponent_text = " ".join(str(e) for e in exponents)
        lines.append(f"{mode} {guard} {search} {offset} {pilot} {count} {win_pos} {exponent_text} "
                     f"{fvalid} {foffset} {tolerance} {reset_after} {delay}")
        if args.branches > 1:
            lines.append(" ".join(f"{c} {w} {tm.weight_root(w)}"
                                  for c, w in zip(captures, weights)))
        lines.append(str(n))
        lines.extend(" ".join(f"{int(bank[i].real)} {int(bank[i].imag)}" for bank in banks)
                     for i in range(n))
        lines.append(f"{len(carriers)} {groups} {known} {sym_in_frame} {frame}")
        lines.extend(" ".join(str(v) for v in c) for c in carriers)
        after_reset = reset_after >= 0
        if reset_after >= 0:
            phase.reset()
    with open(args.out, "w") as handle:
        handle.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
