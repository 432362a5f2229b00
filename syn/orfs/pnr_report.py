#!/usr/bin/env python3
"""Summary of the routed units: reads each flow variant's reports and prints one table."""

import re
import sys
from pathlib import Path

PLATFORM_DESIGN = Path("asap7") / "tcl_rc_syn"
CORNERS = ("WC", "BC")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text(errors="replace")


def signoff(path):
    figures = {}
    for line in read(path).splitlines():
        fields = line.split()
        if not fields:
            continue
        if fields[0] in ("tcl_cells", "tcl_macros", "tcl_unrouted") and len(fields) == 2:
            figures[fields[0][4:]] = int(fields[1])
        elif fields[0] == "tcl_corner" and len(fields) == 10:
            names = fields[2::2]
            if names != ["setup_wns", "setup_tns", "setup_worst", "hold_worst"]:
                raise ReportError(f"{path}: cannot parse '{line}'")
            figures[fields[1]] = [float(value) for value in fields[3::2]]
        else:
            raise ReportError(f"{path}: cannot parse '{line}'")
    for key in ("cells", "macros", "unrouted") + CORNERS:
        if key not in figures:
            raise ReportError(f"{path}: no {key} line")
    return figures


def drc_count(path):
    counts = re.findall(r"Number of violations = (\d+)", read(path))
    if not counts:
        raise ReportError(f"{path}: no violation count")
    return int(counts[-1])


def run_seconds(log_dir):
    total = 0.0
    logs = sorted(log_dir.glob("[1-6]_*.log"))
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    for log in logs:
        text = read(log)
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec", text)
        if match:
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
            continue
        match = re.search(r"^" + re.escape(log.stem) + r"\s+(\d+)\s+\d+", text, re.M)
        if not match:
            raise ReportError(f"{log}: no elapsed time")
        total += int(match.group(1))
    return total


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: pnr_report.py FLOW_WORK_DIR VARIANT...")
    work = Path(sys.argv[1])
    header = ("variant", "cells", "macros", "unrouted", "DRC", "WC WNS", "WC TNS", "WC setup",
              "WC hold", "BC WNS", "BC TNS", "BC setup", "BC hold", "time", "result")
    rows = []
    failed = False
    for variant in sys.argv[2:]:
        reports = work / "reports" / PLATFORM_DESIGN / variant
        logs = work / "logs" / PLATFORM_DESIGN / variant
        try:
            read(logs / "6_report.log")
            figures = signoff(reports / "6_tcl_signoff.rpt")
            drc = drc_count(logs / "5_2_route.log")
            seconds = run_seconds(logs)
        except (ReportError, ValueError) as error:
            print(f"pnr_report: {variant}: {error}", file=sys.stderr)
            rows.append((variant,) + ("-",) * 13 + ("no report",))
            failed = True
            continue
        slacks = [value for corner in CORNERS for value in figures[corner]]
        passed = (figures["unrouted"] == 0 and drc == 0
                  and min(figures[corner][index] for corner in CORNERS for index in (2, 3)) >= 0)
        failed |= not passed
        rows.append((variant, figures["cells"], figures["macros"], figures["unrouted"], drc)
                    + tuple(f"{value:.1f}" for value in slacks)
                    + (f"{seconds / 60:.0f} min", "pass" if passed else "fail"))
    widths = [max(len(str(row[index])) for row in rows + [header]) for index in range(len(header))]
    for row in [header] + rows:
        print("  ".join(str(cell).rjust(width) for cell, width in zip(row, widths)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
