#!/usr/bin/env python3
"""Merge the coverage data of make test and check it against the limits."""

import argparse
import csv
import functools
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.tsv"
KNOWN_MISSES = Path(__file__).resolve().parent / "known_misses.tsv"

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0

# Benches whose runs must all be in the data
SUITES = ["top", "common", "unit_contain", "unit_host", "unit_inbound", "unit_link", "unit_msg",
          "unit_order", "unit_p2p", "unit_reasm", "unit_tracker", "unit_write"]

# Cover points live in the RTL and in the bind files of the testbench
COVER_SOURCES = ["rtl/**/*.sv", "dv/tb/tcl_cover_*.sv"]
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*\n\s*cover property", re.M)

# Verilator's data file: a header, then one point a line as \1key\2value fields and a count
HEADER = "# SystemC::Coverage-3"
RECORD = re.compile(r"C '((?:\x01[^\x01\x02']+\x02[^\x01]*)+)' (\d+)")
RECORD_KEYS = {"f", "l", "t"}

# lcov rows that carry only totals
INFO_TOTALS = {"TN", "LF", "LH", "BRF", "BRH", "FNF", "FNH"}


def shipped(path):
    return path.startswith("rtl/") and not path.startswith("rtl/asap7/")


@functools.cache
def repository_path(name):
    path = Path(name)
    if not path.is_absolute():
        path = REPO / path
    try:
        return str(path.resolve().relative_to(REPO))
    except ValueError:
        return None


def run(command):
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"coverage: {' '.join(command[:3])} failed\n{result.stderr[-2000:]}")


def collect(data_dir, errors):
    wanted = sorted(data_dir.rglob("*.want"))
    if not wanted:
        errors.append(f"no coverage runs under {data_dir}; run make test first")
    files = []
    for want in wanted:
        data = want.with_suffix(".dat")
        if data.is_file():
            files.append(data)
        else:
            errors.append(f"missing coverage file {data.relative_to(data_dir)}")
    for suite in SUITES:
        if not list((data_dir / suite).glob("*.dat")):
            errors.append(f"no coverage data from the {suite} bench")
    return files


def read_points(data, points, unknown, errors):
    """Add one run's points to the merge, each keyed by all of its fields.

    The unit benches name a source by its absolute path and the top-level benches by its path in
    the repository, so the file field is made relative first. Points then merge only where every
    field (file, line, column, type, page, comment, lines and hierarchy) is the same."""
    for number, raw in enumerate(data.read_text(errors="replace").splitlines(), 1):
        if raw == HEADER:
            continue
        match = RECORD.fullmatch(raw)
        fields = [tuple(item.split("\x02", 1)) for item in match[1].split("\x01")[1:]] if match else []
        values = dict(fields)
        if not RECORD_KEYS <= set(values) or not values["f"] or not values["l"].isdigit() \
                or len(values) != len(fields):
            errors.append(f"unparsed line {number} of {data}: {raw[:100]!r}")
            continue
        source = repository_path(values["f"])
        if source is None:
            unknown.add(values["f"])
            continue
        key = tuple((name, source if name == "f" else value) for name, value in fields)
        points[key] += int(match[2])


def write_points(points, merged):
    with merged.open("w") as handle:
        handle.write(HEADER + "\n")
        for key, count in points.items():
            name = "".join(f"\x01{field}\x02{value}" for field, value in key)
            handle.write(f"C '{name}' {count}\n")


def read_info(info, errors):
    """Lines and branches of the shipped RTL in the lcov file of the merged data.

    A branch row is one point, and rows are never added to each other. Each file must have one
    record, which holds as long as every file was made relative before the merge."""
    lines = {}
    branches = []
    seen = set()
    source = None
    for number, raw in enumerate(info.read_text().splitlines(), 1):
        tag, _, value = raw.partition(":")
        fields = value.split(",")
        if tag == "SF" and source is None:
            source = value
            if source in seen:
                errors.append(f"{source} has two records in {info.name}")
            seen.add(source)
        elif raw == "end_of_record" and source is not None:
            source = None
        elif tag in INFO_TOTALS:
            continue
        elif source is None or not info_row(tag, fields):
            errors.append(f"unparsed line {number} of {info.name}: {raw[:100]!r}")
        elif not shipped(source):
            continue
        elif tag == "DA":
            lines[(source, int(fields[0]))] = int(fields[1])
        else:
            branches.append((source, int(fields[0]), 0 if fields[3] == "-" else int(fields[3])))
    if source is not None:
        errors.append(f"{info.name} ends inside the record of {source}")
    return lines, branches


def info_row(tag, fields):
    """DA:line,count or BRDA:line,block,branch,count, where a count of - is zero."""
    if tag == "DA":
        return len(fields) == 2 and fields[0].isdigit() and fields[1].isdigit()
    if tag == "BRDA":
        return len(fields) == 4 and fields[0].isdigit() and (fields[3].isdigit() or fields[3] == "-")
    return False


def read_exclusions(errors):
    rows = []
    with EXCLUSIONS.open() as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not row.get("reason", "").strip():
                errors.append(f"exclusion of {row['file']} {row['first']}-{row['last']} has no reason")
            rows.append((row["file"], int(row["first"]), int(row["last"]), row["reason"]))
    return rows


def read_known_misses(errors):
    """Listed misses: a figure below its limit with the floor it may not fall under, or a
    cover point that the CI set does not hit yet. Each is a known issue, not a pass."""
    figures = {}
    points = {}
    with KNOWN_MISSES.open() as handle:
        for row in csv.DictReader(handle, delimiter="\t"):
            if not row.get("reason", "").strip():
                errors.append(f"known miss {row['name']} has no reason")
            if row["kind"] == "figure":
                figures[row["name"]] = float(row["floor"])
            elif row["kind"] == "cover":
                points[(row["file"], row["name"])] = row["reason"]
            else:
                errors.append(f"known miss {row['name']} has an unknown kind {row['kind']}")
    return figures, points


def excluded(rows, source, line):
    return any(source == path and first <= line <= last for path, first, last, _ in rows)


def user_points(points):
    """Hit counts of every cover point, summed per file and label."""
    hits = defaultdict(int)
    for key, count in points.items():
        fields = dict(key)
        if fields["t"] == "user":
            hits[(fields["f"], fields.get("o", ""))] += count
    return hits


def declared_points():
    points = set()
    for pattern in COVER_SOURCES:
        for path in sorted(REPO.glob(pattern)):
            for label in COVER_LABEL.findall(path.read_text()):
                points.add((str(path.relative_to(REPO)), label))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data_dir", type=Path)
    parser.add_argument("out_dir", type=Path)
    args = parser.parse_args()
    errors = []

    files = collect(args.data_dir, errors)
    if not files:
        sys.exit("coverage: " + "\n".join(errors))
    points = defaultdict(int)
    unknown = set()
    for data in files:
        read_points(data, points, unknown, errors)
    for name in sorted(unknown):
        errors.append(f"coverage data names a file outside the repository: {name}")
    args.out_dir.mkdir(parents=True, exist_ok=True)
    merged = args.out_dir / "merged.dat"
    info = args.out_dir / "merged.info"
    write_points(points, merged)
    run(["verilator_coverage", "--write-info", str(info), str(merged)])

    lines, branches = read_info(info, errors)
    exclusions = read_exclusions(errors)
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, line), count in lines.items():
        if excluded(exclusions, source, line):
            continue
        per_file[source][0] += 1
        per_file[source][1] += count > 0
    for source, line, count in branches:
        if excluded(exclusions, source, line):
            continue
        per_file[source][2] += 1
        per_file[source][3] += count > 0
    for path, first, last, _ in exclusions:
        if not any(source == path and first <= line <= last for source, line in lines):
            errors.append(f"exclusion {path} {first}-{last} matches no coverage point")

    report = [f"{'file':48} {'lines':>14} {'branches':>14}"]
    for source in sorted(per_file):
        total_lines, hit_lines, total_branches, hit_branches = per_file[source]
        report.append(f"{source:48} {hit_lines:5}/{total_lines:<5} {percent(hit_lines, total_lines):5.1f}% "
                      f"{hit_branches:5}/{total_branches:<5} {percent(hit_branches, total_branches):5.1f}%")
    total_lines = sum(row[0] for row in per_file.values())
    hit_lines = sum(row[1] for row in per_file.values())
    total_branches = sum(row[2] for row in per_file.values())
    hit_branches = sum(row[3] for row in per_file.values())
    line_figure = percent(hit_lines, total_lines)
    branch_figure = percent(hit_branches, total_branches)
    report.append(f"{'shipped RTL':48} {hit_lines:5}/{total_lines:<5} {line_figure:5.1f}% "
                  f"{hit_branches:5}/{total_branches:<5} {branch_figure:5.1f}%")
    if total_lines == 0 or total_branches == 0:
        errors.append("no line or branch of the shipped RTL is in the data")
    known_figures, known_points = read_known_misses(errors)
    misses = []
    for name, figure, limit in (("lines", line_figure, LINE_LIMIT),
                                ("branches", branch_figure, BRANCH_LIMIT)):
        if figure >= limit:
            continue
        floor = known_figures.get(name)
        if floor is None:
            errors.append(f"{name} coverage {figure:.1f}% is below {limit}%")
        elif figure < floor:
            errors.append(f"{name} coverage {figure:.1f}% is below {limit}% and below its "
                          f"listed floor of {floor:.1f}%")
        else:
            misses.append(f"{name} coverage {figure:.1f}% is below {limit}% (known issue)")

    hits_per_point = user_points(points)
    report.append("")
    report.append(f"{'cover point':72} hits")
    for key in sorted(declared_points() | set(hits_per_point)):
        source, label = key
        hits = hits_per_point.get(key)
        report.append(f"{source + ' ' + label:72} {'missing' if hits is None else hits}")
        if hits is None:
            errors.append(f"cover point {label} ({source}) is not in the coverage data")
        elif hits == 0 and key in known_points:
            misses.append(f"cover point {label} ({source}) was never hit (known issue)")
        elif hits == 0:
            errors.append(f"cover point {label} ({source}) was never hit")
    for source, label in sorted(set(known_points) - set(hits_per_point)):
        errors.append(f"known miss {label} ({source}) names no cover point in the data")

    (args.out_dir / "summary.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report))
    print(f"\nlines {line_figure:.1f}% (limit {LINE_LIMIT}%), branches {branch_figure:.1f}% "
          f"(limit {BRANCH_LIMIT}%), {len(files)} runs merged")
    if misses:
        print("\n".join(["", f"{len(misses)} listed misses, each a known issue:"] + misses))
    if errors:
        print("\n".join(["", "make coverage failed:"] + errors), file=sys.stderr)
        sys.exit(1)


if __name__ == "__main__":
    main()
