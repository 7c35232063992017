#!/usr/bin/env python3
"""Merge Verilator coverage files and report line, branch and cover-point coverage per RTL unit.

Points are Verilator's own: a line point per statement block, a branch point per arm of an if,
case or conditional, a user point per cover property. The same source point from every testbench,
top-level run and parameter set is merged into one, so a point counts as hit when any run reached
it. Points of the shipped builds are added with a count of zero, so RTL that no test compiles
still counts. A unit is a folder of rtl/; its bound checkers (chk/) are not design RTL.
"""

import argparse
import collections
import pathlib
import re
import subprocess
import sys

RECORD = re.compile(r"^C '(.*)' (\d+)$")
EXCLUSION = re.compile(r'^(\S+?):(\d+)(?:-(\d+))?\s+"([^"]+)"\s+(\S.*)$')
HEADER = "# SystemC::Coverage-3"
FIELD_START = "\x01"
VALUE_START = "\x02"
METRICS = ("line", "branch")


class ReportError(Exception):
    pass


def read_points(path):
    """Records of one coverage file as (fields, key text, count); any odd line is an error."""
    text = path.read_text(errors="strict")
    lines = text.splitlines()
    if not lines or lines[0] != HEADER:
        raise ReportError(f"{path}: missing coverage header (empty or cut short)")
    records = []
    for number, line in enumerate(lines[1:], start=2):
        match = RECORD.match(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line: {line[:80]!r}")
        key, count = match.groups()
        parts = key.split(FIELD_START)
        if parts[0] != "":
            raise ReportError(f"{path}:{number}: unparsed key")
        fields = {}
        for part in parts[1:]:
            name, separator, value = part.partition(VALUE_START)
            if not separator:
                raise ReportError(f"{path}:{number}: unparsed key field {part!r}")
            fields[name] = value
        for name in ("f", "l", "n", "t", "o"):
            if name not in fields:
                raise ReportError(f"{path}:{number}: key without field {name}")
        records.append((fields, key, int(count)))
    if not records:
        raise ReportError(f"{path}: no coverage points")
    return records


def source_name(root, name):
    path = pathlib.Path(name)
    if not path.is_absolute():
        path = root / path
    try:
        return str(path.resolve().relative_to(root))
    except ValueError:
        return str(path)


def read_exclusions(path, root):
    """Excluded line ranges; the quoted text must stand on the first line, so a range that moved
    with an edit is caught instead of hiding other lines."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        stripped = line.strip()
        if not stripped or stripped.startswith("#"):
            continue
        match = EXCLUSION.match(stripped)
        if not match:
            raise ReportError(f'{path}:{number}: unparsed exclusion (want FILE:LINE[-LINE] "TEXT" '
                              f'REASON)')
        name, first, last, anchor, reason = match.groups()
        first = int(first)
        last = int(last) if last else first
        if last < first:
            raise ReportError(f"{path}:{number}: empty line range")
        source = (root / name).read_text().splitlines() if (root / name).is_file() else []
        if len(source) < last or anchor not in source[first - 1]:
            raise ReportError(f"{path}:{number}: {name}:{first} does not hold {anchor!r}")
        exclusions.append({"file": name, "first": first, "last": last, "reason": reason,
                           "where": f"{path.name}:{number}", "points": 0})
    return exclusions


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else "(top folder)"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def line_ranges(numbers):
    numbers = sorted(set(numbers))
    ranges = []
    for number in numbers:
        if ranges and number == ranges[-1][1] + 1:
            ranges[-1][1] = number
        else:
            ranges.append([number, number])
    return ", ".join(f"{a}" if a == b else f"{a}-{b}" for a, b in ranges)


def tool_summary(verilator_coverage, merged, annotate_dir, root):
    """Totals of verilator_coverage itself for the design file, as a check of our own counts."""
    result = subprocess.run([verilator_coverage, "--annotate", str(annotate_dir), "--annotate-min",
                             "1", str(merged)], capture_output=True, text=True, cwd=root)
    if result.returncode != 0:
        raise ReportError(f"verilator_coverage --annotate failed: {result.stderr.strip()}")
    totals = {}
    for line in result.stdout.splitlines():
        match = re.match(r"^\s+(\w+)\s*:\s*[\d.]+% \(\s*(\d+)/\s*(\d+)\)$", line)
        if match:
            totals[match.group(1)] = (int(match.group(2)), int(match.group(3)))
    for metric in METRICS:
        if metric not in totals:
            raise ReportError(f"verilator_coverage summary has no {metric} line")
    # The summary leaves out the user line when there is no cover point
    totals.setdefault("user", (0, 0))
    return totals


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", required=True, type=pathlib.Path)
    parser.add_argument("--data", required=True, type=pathlib.Path,
                        help="folder with one subfolder of coverage files per suite")
    parser.add_argument("--suite", action="append", default=[], help="suite that must have data")
    parser.add_argument("--design", action="append", default=[],
                        help="subfolder with the zero-count points of a shipped build")
    parser.add_argument("--failed", nargs="*", default=[], help="suites whose tests failed")
    parser.add_argument("--exclusions", required=True, type=pathlib.Path)
    parser.add_argument("--target", required=True, type=float)
    parser.add_argument("--out", required=True, type=pathlib.Path)
    parser.add_argument("--verilator-coverage", default="verilator_coverage")
    args = parser.parse_args()

    root = args.root.resolve()
    out = args.out
    out.mkdir(parents=True, exist_ok=True)
    errors = []

    # Read every run, merge by source point
    points = {}
    files_read = collections.Counter()
    for folder, zero in [(name, False) for name in args.suite] + [(n, True) for n in args.design]:
        paths = sorted((args.data / folder).glob("*.dat"))
        if not paths:
            errors.append(f"{folder}: no coverage file")
            continue
        for path in paths:
            try:
                records = read_points(path)
            except (ReportError, UnicodeDecodeError) as error:
                errors.append(str(error))
                continue
            files_read[folder] += 1
            for fields, key, count in records:
                name = source_name(root, fields["f"])
                ident = (name, int(fields["l"]), int(fields["n"]), fields["t"], fields["o"])
                point = points.setdefault(ident, {"key": key, "count": 0, "name": name,
                                                  "label": fields["o"], "scope": fields.get("h", "")})
                point["count"] += 0 if zero else count

    try:
        exclusions = read_exclusions(args.exclusions, root)
    except ReportError as error:
        errors.append(str(error))
        exclusions = []

    # Scope: design RTL, bound checkers, cover points
    design = {}
    covers = {}
    for ident, point in points.items():
        name, line, _, kind, _ = ident
        if kind == "user":
            covers[ident] = point
            continue
        if not name.startswith("rtl/") or "/chk/" in name:
            continue
        if kind not in METRICS:
            errors.append(f"{name}:{line}: unexpected point type {kind}")
            continue
        design[ident] = point

    excluded = []
    for ident in list(design) + list(covers):
        name, line = ident[0], ident[1]
        for exclusion in exclusions:
            if exclusion["file"] == name and exclusion["first"] <= line <= exclusion["last"]:
                point = design.pop(ident, None) or covers.pop(ident)
                exclusion["points"] += 1
                excluded.append((ident, exclusion))
                if point["count"]:
                    errors.append(f"{name}:{line}: excluded as unreachable but hit "
                                  f"{point['count']} times ({exclusion['where']})")
                break
    for exclusion in exclusions:
        if not exclusion["points"]:
            errors.append(f"{exclusion['where']}: exclusion {exclusion['file']}:"
                          f"{exclusion['first']} matches no point")

    # Totals per unit and file
    units = collections.defaultdict(lambda: {m: [0, 0] for m in METRICS})
    per_file = collections.defaultdict(lambda: {m: [0, 0] for m in METRICS})
    missed = collections.defaultdict(list)
    for ident, point in design.items():
        name, line, _, kind, _ = ident
        hit = 1 if point["count"] else 0
        for table in (units[unit_of(name)], units["overall"], per_file[name]):
            table[kind][0] += hit
            table[kind][1] += 1
        if not hit:
            missed[name].append(line)

    # Our merged design file, then the tool's own totals of it
    merged = out / "design.dat"
    with merged.open("w") as handle:
        handle.write(HEADER + "\n")
        for ident in sorted(list(design) + list(covers)):
            point = design.get(ident) or covers[ident]
            handle.write(f"C '{point['key']}' {point['count']}\n")
    tool = {}
    try:
        tool = tool_summary(args.verilator_coverage, merged.resolve(), out.resolve() / "annotate", root)
        overall = units["overall"]
        ours = {"line": tuple(overall["line"]), "branch": tuple(overall["branch"]),
                "user": (sum(1 for p in covers.values() if p["count"]), len(covers))}
        for metric, counts in ours.items():
            if tool[metric] != counts:
                errors.append(f"{metric} totals differ: ours {counts}, verilator_coverage "
                              f"{tool[metric]}")
    except ReportError as error:
        errors.append(str(error))
    info = subprocess.run([args.verilator_coverage, "--write-info", str(out / "design.info"),
                           str(merged)], capture_output=True, text=True)
    if info.returncode != 0:
        errors.append(f"verilator_coverage --write-info failed: {info.stderr.strip()}")

    # Verilator 5.052 never counts an if or case arm that ends in a return inside a function, even
    # when it runs, so misses on a return (or on a begin whose next line returns) are listed apart;
    # they stay in the figures
    sources = {}
    on_return = []
    for name in missed:
        if name not in sources:
            path = root / name
            sources[name] = path.read_text().splitlines() if path.is_file() else []
        lines = sources[name]
        for line in missed[name]:
            text = lines[line - 1] if line <= len(lines) else ""
            if text.rstrip().endswith("begin") and line < len(lines):
                text += lines[line]
            if re.search(r"\breturn\b", text):
                on_return.append((name, line))

    # RTL files that no run compiled
    seen = {ident[0] for ident in points}
    unseen = sorted(str(path.relative_to(root)) for path in (root / "rtl").rglob("*.sv")
                    if "chk" not in path.parts and str(path.relative_to(root)) not in seen)

    # Verdict: every unit and the whole at the target
    short = [(unit, metric) for unit in sorted(units) for metric in METRICS
             if percent(*units[unit][metric]) < args.target]
    missed_covers = sorted(ident for ident, point in covers.items() if not point["count"])
    verdict = not errors and not short and not missed_covers and not args.failed
    cover_units = collections.defaultdict(lambda: [0, 0])
    for ident, point in covers.items():
        cover_units[unit_of(ident[0])][0] += 1 if point["count"] else 0
        cover_units[unit_of(ident[0])][1] += 1

    report = []
    report.append(f"Coverage of rtl/ per unit (bound checkers in rtl/*/chk not counted), "
                  f"target {args.target:g}% of lines and branches in every unit")
    report.append("")
    report.append(f"{'unit':16} {'line points':>20} {'branch points':>20} {'cover points':>14}")
    for unit in sorted(u for u in units if u != "overall") + ["overall"]:
        cells = []
        for metric in METRICS:
            hit, total = units[unit][metric]
            cells.append(f"{percent(hit, total):6.1f}% {hit:5}/{total:<5}")
        if unit == "overall":
            hit_covers = len(covers) - len(missed_covers)
            cells.append(f"{hit_covers}/{len(covers)}")
        else:
            cells.append("{}/{}".format(*cover_units.get(unit, (0, 0))))
        report.append(f"{unit:16} {cells[0]:>20} {cells[1]:>20} {cells[2]:>14}")
    report.append("")
    report.append(f"cover points: {len(covers) - len(missed_covers)}/{len(covers)} hit, unhit:")
    for ident in missed_covers:
        report.append(f"  {covers[ident]['label']} ({ident[0]}:{ident[1]})")
    report.append("")
    report.append("coverage files read: " + ", ".join(f"{k} {v}" for k, v in files_read.items()))
    if tool:
        report.append("verilator_coverage totals of design.dat: " + ", ".join(
            f"{m} {tool[m][0]}/{tool[m][1]}" for m in METRICS + ("user",)))
    report.append("")
    report.append(f"exclusions: {len(excluded)} points")
    for exclusion in exclusions:
        report.append(f"  {exclusion['file']}:{exclusion['first']}-{exclusion['last']} "
                      f"({exclusion['points']} points) {exclusion['reason']}")
    report.append("")
    report.append("RTL files with no coverage point in any run (not compiled, or no statements):")
    for name in unseen:
        report.append(f"  {name}")
    report.append("")
    report.append(f"missed points on a return: {len(on_return)} (Verilator 5.052 leaves an if or "
                  f"case arm that returns from a function at zero even when it runs, so some of "
                  f"these may be covered)")
    for name in sorted({n for n, _ in on_return}):
        report.append(f"  {name}: lines {line_ranges(l for n, l in on_return if n == name)}")
    report.append("")
    report.append("missed points per file (line numbers), most first:")
    for name in sorted(missed, key=lambda n: -len(missed[n])):
        line_table = per_file[name]["line"]
        branch_table = per_file[name]["branch"]
        report.append(f"  {name}: {len(missed[name])} missed, line {line_table[0]}/"
                      f"{line_table[1]}, branch {branch_table[0]}/{branch_table[1]}")
        report.append(f"    lines {line_ranges(missed[name])}")
    report.append("")
    for suite in args.failed:
        report.append(f"FAILED suite: {suite} (its coverage is partial)")
    for unit, metric in short:
        report.append(f"BELOW TARGET: {unit} {metric} {percent(*units[unit][metric]):.1f}% "
                      f"< {args.target:g}%")
    for ident in missed_covers:
        report.append(f"MISSED cover point: {covers[ident]['label']} ({ident[0]}:{ident[1]})")
    for error in errors:
        report.append(f"ERROR: {error}")
    report.append("PASS coverage" if verdict else "FAIL coverage")
    text = "\n".join(report) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    return 0 if verdict else 1


if __name__ == "__main__":
    sys.exit(main())
