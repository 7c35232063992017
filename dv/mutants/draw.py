#!/usr/bin/env python3
"""Draw mutant lines from a unit's RTL and append them to the mutant table.

Lines are drawn once with shuf from a fixed random source, as many from control logic and from
the datapath as asked (the table as a whole holds half of each), and each line gets the first
operator of the fixed list that applies to it. Rows are only ever added: an existing table keeps
its rows and numbering.
"""

import argparse
import csv
import hashlib
import pathlib
import re
import subprocess
import tempfile

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.csv"
FIELDS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver", "proof"]

# Fixed operator list, tried in order; the first that matches the line is applied once
CONTROL_OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"<=(?!\s*[^;]*;\s*$)", ">"),
    (r"\s>=\s", " > "),
    (r"\s<\s", " <= "),
    (r"\s>\s", " >= "),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"if \(", "if (!"),
]
DATAPATH_OPERATORS = [
    (r"\s\+\s", " - "),
    (r"\s-\s", " + "),
    (r">>>\s*(\d+)", lambda m: f">>> {int(m.group(1)) + 1}"),
    (r">>\s*(\d+)", lambda m: f">> {int(m.group(1)) + 1}"),
    (r"<<\s*(\d+)", lambda m: f"<< {int(m.group(1)) + 1}"),
    (r"\s\^\s", " & "),
    (r"\s&\s", " | "),
    (r"~", ""),
    (r"\[(\d+)\]", lambda m: f"[{max(int(m.group(1)) - 1, 0) if int(m.group(1)) else 1}]"),
]
CONTROL_HINTS = re.compile(r"\b(if|case|state|valid|enable|done|start|ready|busy|count|_q\s*<=\s*1'b)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|input|output|localparam|parameter|typedef|"
                  r"if \(!rst_n\)|if \(!out_rst_n\)|"
                  r"logic\s|end\b|begin\b|else\b|default|assert|assign\s+\w+\s*=\s*'0;)")


def committed_text(path):
    """The committed version of a file: mutants are drawn on and applied to what is committed."""
    relative = str(path.relative_to(ROOT))
    return subprocess.run(["git", "show", f"HEAD:{relative}"], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout


def added_lines(path, since):
    """Numbers of the lines of a file's committed version that are new since a revision."""
    relative = str(path.relative_to(ROOT))
    diff = subprocess.run(["git", "diff", "-U0", since, "HEAD", "--", relative], cwd=ROOT, text=True,
                          capture_output=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        start, count = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(start, start + count))
    return numbers


def candidate_lines(files, since=None):
    """Every line that has an operator from one of the lists, with its class; with a revision,
    only the lines added since it."""
    rows = []
    for path in files:
        new_lines = added_lines(path, since) if since else None
        for number, text in enumerate(committed_text(path).splitlines(), start=1):
            if SKIP.match(text) or not text.strip():
                continue
            if new_lines is not None and number not in new_lines:
                continue
            is_control = bool(CONTROL_HINTS.search(text))
            operators = CONTROL_OPERATORS if is_control else DATAPATH_OPERATORS
            if any(re.search(pattern, text) for pattern, _ in operators):
                rows.append((path, number, "control" if is_control else "datapath", text))
    return rows


def mutate(text, operators):
    for pattern, replacement in operators:
        new = re.sub(pattern, replacement, text, count=1)
        if new != text:
            return new
    return None


def shuffled(items, seed):
    """Order items with shuf, whose random bytes come from the seed, so a draw can be repeated."""
    with tempfile.NamedTemporaryFile() as source:
        for block in range(4096):
            source.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())
        source.flush()
        listing = "\n".join(str(index) for index in range(len(items))) + "\n"
        result = subprocess.run(["shuf", f"--random-source={source.name}"], input=listing,
                                text=True, capture_output=True, check=True)
    return [items[int(line)] for line in result.stdout.split()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit", help="folder under rtl/")
    parser.add_argument("control", type=int, help="rows to add from control logic")
    parser.add_argument("datapath", type=int, help="rows to add from the datapath")
    parser.add_argument("test", help="make target that must catch these mutants")
    parser.add_argument("--seed", default="msh", help="seed of the draw")
    parser.add_argument("--since", help="draw only from lines added since this revision")
    args = parser.parse_args()

    unit_dir = ROOT / "rtl" / args.unit
    tracked = subprocess.run(["git", "ls-files", f"rtl/{args.unit}"], cwd=ROOT, text=True,
                             capture_output=True, check=True).stdout.split()
    files = sorted(ROOT / name for name in tracked
                   if name.endswith(".sv") and "/chk/" not in name and not name.endswith("_pkg.sv"))
    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
    taken = {(row["file"], row["line"]) for row in rows}

    candidates = shuffled(candidate_lines(files, args.since), f"{args.seed}:{args.unit}")
    wanted = {"control": args.control, "datapath": args.datapath}
    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    for path, number, kind, text in candidates:
        relative = str(path.relative_to(ROOT))
        if wanted[kind] == 0 or (relative, str(number)) in taken:
            continue
        operators = CONTROL_OPERATORS if kind == "control" else DATAPATH_OPERATORS
        new = mutate(text, operators)
        if new is None:
            continue
        rows.append({"id": next_id, "unit": args.unit, "file": relative, "line": number,
                     "class": kind, "old": text.strip(), "new": new.strip(), "test": args.test,
                     "waiver": "", "proof": ""})
        next_id += 1
        wanted[kind] -= 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS)
        writer.writeheader()
        writer.writerows(rows)
    print(f"{TABLE.relative_to(ROOT)}: {len(rows)} rows")


if __name__ == "__main__":
    main()
