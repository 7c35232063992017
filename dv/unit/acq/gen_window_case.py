#!/usr/bin/env python3
"""Write the symbol window test: stimulus events and the model's expected output."""

import argparse
import os

import window_model as model


def scenario(count0, max_log2):
    def count(index):
        return (count0 + index) % model.COUNT_MOD

    events = [
        (0, "enable", [1]), (0, "bound", [20]),
        (5, "load", [count(200), 0, 0]),
        (3000, "move", [3]), (6000, "move", [-5]), (9000, "move", [30]), (9500, "move", [-7]),
        (11000, "move", [20]), (12000, "move", [-20]),
        (16000, "bound", [127]), (16100, "move", [-100]), (18000, "move", [100]),
        (20000, "enable", [0]), (20100, "enable", [1]),
        (20100, "load", [count(20150), 0, 2]),
        (24000, "move", [-20]),
        (26000, "load", [count(26000) - 5, 0, 3]),
        (28000, "move", [-127]), (30000, "move", [-128]),
        (31990, "move", [6]),
        (32000, "load", [count(32010), 1, 1]),
        (36000, "move", [9]),
        (45000, "load", [count(45010), 2, 3]),
        (52000, "move", [-3]),
        (70000, "reset", []),
        (70000, "load", [count(70000), 0, 0]),
        (75000, "move", [1]), (80000, "move", [-1]),
    ]
    length = 70000 + 273 * 2112 + 3000
    events.append((length - 2500, "move", [2]))
    return sorted(events, key=lambda item: item[0]), length


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--max-log2", type=int, default=13)
    options = parser.parse_args()
    os.makedirs(options.out, exist_ok=True)
    count0 = model.COUNT_MOD - 3000
    events, length = scenario(count0, options.max_log2)
    expected = model.run(events, count0, length, options.max_log2)
    base = os.path.join(options.out, "window")
    with open(base + ".events", "w") as handle:
        for index, kind, args in events:
            values = (args + [0, 0, 0])[:3]
            handle.write(f"{index} {kind} {values[0]} {values[1]} {values[2]}\n")
    # fill writes are stored as runs of consecutive addresses and counts
    lines = []
    run = None
    for item in expected:
        if item[0] == "W":
            follows = run and item[1] == run[1] + run[3]
            if follows and item[2] == (run[2] + run[3]) % model.COUNT_MOD:
                run[3] += 1
                continue
            if run:
                lines.append(f"R {run[1]} {run[2]} {run[3]}")
            run = ["R", item[1], item[2], 1]
        else:
            if run:
                lines.append(f"R {run[1]} {run[2]} {run[3]}")
                run = None
            lines.append(f"{item[0]} {item[1]} {item[2]} 0")
    if run:
        lines.append(f"R {run[1]} {run[2]} {run[3]}")
    with open(base + ".expect", "w") as handle:
        handle.write("\n".join(lines) + "\n")
    with open(base + ".args", "w") as handle:
        handle.write(f"+events={base}.events +expect={base}.expect +count0={count0} "
                     f"+length={length}\n")
    boundaries = sum(1 for item in expected if item[0] == "B")
    moves = sum(1 for item in expected if item[0] == "M")
    clamps = sum(1 for item in expected if item[0] == "M" and item[2])
    print(f"window case: {length} samples, {boundaries} boundaries, {moves} moves, "
          f"{clamps} clamped")


if __name__ == "__main__":
    main()
