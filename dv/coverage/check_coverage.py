#!/usr/bin/env python3
"""Merge the coverage data of make test and check it against the limits."""

import argparse
import csv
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


def shipped(path):
    return path.startswith("rtl/") and not path.startswith("rtl/asap7/")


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


def read_info(info):
    """Lines and branches of the shipped RTL, keyed by file and position."""
    lines = defaultdict(int)
    branches = defaultdict(int)
    source = None
    unknown = set()
    ordinal = defaultdict(int)
    for raw in info.read_text().splitlines():
        if raw.startswith("SF:"):
            source = repository_path(raw[3:])
            if source is None:
                unknown.add(raw[3:])
            ordinal.clear()
        elif raw == "end_of_record":
            source = None
        elif source is None or not shipped(source):
            continue
        elif raw.startswith("DA:"):
            line, count = raw[3:].split(",")[:2]
            lines[(source, int(line))] += int(count)
        elif raw.startswith("BRDA:"):
            line, block, branch, count = raw[5:].split(",")
            key = (int(line), block, branch)
            ordinal[key] += 1
            hits = 0 if count == "-" else int(count)
            branches[(source, int(line), block, branch, ordinal[key])] += hits
    return lines, branches, unknown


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


def read_user_points(merged):
    """Hit counts of every cover point, summed per file and label."""
    points = defaultdict(int)
    for raw in merged.read_text(errors="replace").splitlines():
        if not raw.startswith("C '"):
            continue
        body, count = raw[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        if fields.get("t") != "user":
            continue
        source = repository_path(fields["f"])
        points[(source, fields["o"])] += int(count)
    return points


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
    args.out_dir.mkdir(parents=True, exist_ok=True)
    merged = args.out_dir / "merged.dat"
    info = args.out_dir / "merged.info"
    run(["verilator_coverage", "--write", str(merged)] + [str(path) for path in files])
    run(["verilator_coverage", "--write-info", str(info), str(merged)])

    lines, branches, unknown = read_info(info)
    for name in sorted(unknown):
        errors.append(f"coverage data names a file outside the repository: {name}")
    exclusions = read_exclusions(errors)
    used = set()
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for (source, line), count in lines.items():
        if excluded(exclusions, source, line):
            used.add(source)
            continue
        per_file[source][0] += 1
        per_file[source][1] += count > 0
    for (source, line, *_), count in branches.items():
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

    points = read_user_points(merged)
    report.append("")
    report.append(f"{'cover point':72} hits")
    for key in sorted(declared_points() | set(points)):
        source, label = key
        hits = points.get(key)
        report.append(f"{source + ' ' + label:72} {'missing' if hits is None else hits}")
        if hits is None:
            errors.append(f"cover point {label} ({source}) is not in the coverage data")
        elif hits == 0 and key in known_points:
            misses.append(f"cover point {label} ({source}) was never hit (known issue)")
        elif hits == 0:
            errors.append(f"cover point {label} ({source}) was never hit")
    for source, label in sorted(set(known_points) - set(points)):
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
