#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table.

Candidate lines of each unit are shuffled by shuf with a seeded byte stream, and
each drawn line gets one fault from the fixed operator list below. Rows are only
ever appended: a unit that already has rows keeps them, and a later draw for a
new unit adds its own.
"""

import argparse
import csv
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test"]

# Units, their files and the tests that own them
UNITS = {
    "tracker": {
        "files": [
            "rtl/port/tcl_tag_tracker.sv",
            "rtl/port/tcl_tag_free_list.sv",
            "rtl/port/tcl_timer_wheel.sv",
            "rtl/port/tcl_admission.sv",
        ],
        "test": "dv/unit/tracker",
    },
    "reasm": {
        "files": sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl/reasm").glob("*.sv")),
        "test": "dv/unit/reasm",
    },
    "link": {
        "files": [
            "rtl/port/tcl_ob_read.sv",
            "rtl/port/tcl_ob_read_cut.sv",
            "rtl/port/tcl_np_queue.sv",
            "rtl/port/tcl_tx_arb.sv",
            "rtl/port/tcl_fc_manager.sv",
            "rtl/port/tcl_rx_parser.sv",
        ],
        "test": "dv/unit/link",
    },
    "host": {
        "files": sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl/host").glob("*.sv"))
        + ["rtl/regs/tcl_regs.sv"],
        "test": "dv/unit/host",
    },
    "write": {
        "files": sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl/port").glob("tcl_ob_write*.sv")),
        "test": "dv/unit/write",
    },
    "order": {
        "files": ["rtl/port/tcl_ob_order.sv", "rtl/port/tcl_ob_seq.sv", "rtl/port/tcl_order_queue.sv"],
        "test": "dv/unit/order",
    },
    "contain": {
        "files": ["rtl/port/tcl_contain.sv", "rtl/port/tcl_err_log.sv"],
        "test": "dv/unit/contain",
    },
    "msg": {
        "files": ["rtl/msg/tcl_msg_unit.sv"],
        "test": "dv/unit/msg",
    },
    "inbound": {
        "files": sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl/inbound").glob("*.sv")),
        "test": "dv/unit/inbound",
    },
    "p2p": {
        "files": sorted(str(p.relative_to(REPO)) for p in (REPO / "rtl/p2p").glob("*.sv")),
        "test": "dv/unit/p2p",
    },
    "common": {
        "files": [
            "rtl/common/tcl_fifo.sv",
            "rtl/common/tcl_skid.sv",
            "rtl/common/tcl_realign.sv",
            "rtl/common/tcl_ram_1r1w.sv",
        ],
        "test": "dv/common",
    },
}

# Fixed operator list: (pattern, replacement)
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    (" + ", " - "),
    (" - ", " + "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" >= ", " > "),
    (" > ", " >= "),
    (" < ", " <= "),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    ("'1", "'0"),
    ("'0", "'1"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|valid|ready|state|enable|grant|full|empty|stall|take|pop|push|last|sop|eop)\w*|&&|\|\||==|!="
)
SKIP_START = re.compile(
    r"^\s*(//|logic\b|input\b|output\b|parameter\b|localparam\b|typedef\b|import\b|module\b|"
    r"end\w*\b|`|assert\b|assume\b|cover\b|property\b|\$|initial\b|function\b|task\b|"
    r"genvar\b|int\b|always\w*\b|else\s*$|begin\b|default:\s*$|\))"
)


def candidate_lines(path):
    """Logic lines outside the assertion blocks where an operator applies."""
    lines = (REPO / path).read_text().splitlines()
    in_sim_only = 0
    reset_indent = None
    found = []
    for number, text in enumerate(lines, start=1):
        stripped = text.strip()

        # Reset branches only load constants; a fault there says little about the logic
        indent = len(text) - len(text.lstrip())
        if reset_indent is not None:
            if stripped.startswith("end") and indent <= reset_indent:
                reset_indent = None
            continue
        if re.match(r"if \(!rst_ni\)", stripped):
            reset_indent = indent
            continue
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_sim_only += 1
            continue
        if in_sim_only and stripped.startswith("`endif"):
            in_sim_only -= 1
            continue
        if in_sim_only or not stripped or SKIP_START.match(text):
            continue
        code = text.split("//")[0]
        if "=" not in code and "if (" not in code and "?" not in code:
            continue
        operators = [op for op in OPERATORS if op[0] in code and not (op[0] == "!" and "!=" in code)]
        if operators:
            found.append((path, number, code, operators))
    return found


def shuffled(items, seed):
    """Order items with shuf, reading its randomness from a stream made from seed."""
    stream = random.Random(seed).randbytes(1 << 20)
    with tempfile.NamedTemporaryFile() as source:
        source.write(stream)
        source.flush()
        keys = "\n".join(str(i) for i in range(len(items))) + "\n"
        result = subprocess.run(
            ["shuf", f"--random-source={source.name}"],
            input=keys,
            capture_output=True,
            text=True,
            check=True,
        )
    return [items[int(k)] for k in result.stdout.split()]


def mutate(code, operators, path, number):
    """Apply one operator, chosen by a hash of the place, to its first match."""
    digest = hashlib.sha256(f"{path}:{number}".encode()).digest()
    pattern, replacement = operators[digest[0] % len(operators)]
    return code.replace(pattern, replacement, 1)


def follow(rows):
    """Move each row whose line has shifted to the line that now holds its old text. A row
    whose text is gone from its file leaves the table, and an ambiguous one takes the match
    nearest its old line."""
    kept = []
    for row in rows:
        lines = (REPO / row["file"]).read_text().splitlines() if (REPO / row["file"]).exists() else []
        number = int(row["line"])
        if 0 < number <= len(lines) and row["old"] in lines[number - 1]:
            kept.append(row)
            continue
        matches = [n for n, text in enumerate(lines, start=1) if text.split("//")[0].strip() == row["old"]]
        if not matches:
            print(f"{row['id']}: its line is gone from {row['file']}, row removed")
            continue
        best = min(matches, key=lambda n: abs(n - number))
        print(f"{row['id']}: {row['file']} line {number} -> {best}"
              + (f" (nearest of {len(matches)})" if len(matches) > 1 else ""))
        row["line"] = str(best)
        kept.append(row)
    return kept


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--units", nargs="*", default=[], help="units to draw for")
    parser.add_argument("--follow", action="store_true",
                        help="first move rows whose lines have shifted in their files")
    parser.add_argument("--total", type=int, default=30, help="rows across every unit")
    parser.add_argument("--seed", type=int, default=20261220)
    args = parser.parse_args()

    rows = []
    if TABLE.exists():
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    if args.follow:
        rows = follow(rows)
    have = {row["unit"] for row in rows}
    units = [unit for unit in args.units if unit not in have]
    if args.units and not units:
        print("every named unit already has rows; nothing drawn")

    # Share of the total by candidate count
    pools = {unit: [c for f in UNITS[unit]["files"] for c in candidate_lines(f)] for unit in UNITS}
    all_candidates = sum(len(p) for p in pools.values())
    next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
    for unit in units:
        quota = max(2, round(args.total * len(pools[unit]) / all_candidates))
        pool = shuffled(pools[unit], f"{args.seed}:{unit}")
        control = [c for c in pool if CONTROL_WORDS.search(c[2])]
        data = [c for c in pool if not CONTROL_WORDS.search(c[2])]
        picks = control[: (quota + 1) // 2] + data[: quota // 2]
        picks += [c for c in pool if c not in picks][: quota - len(picks)]
        for path, number, code, operators in picks:
            new = mutate(code, operators, path, number)
            rows.append(
                {
                    "id": f"m{next_id:02d}",
                    "unit": unit,
                    "class": "control" if CONTROL_WORDS.search(code) else "data",
                    "file": path,
                    "line": str(number),
                    "old": code.strip(),
                    "new": new.strip(),
                    "test": UNITS[unit]["test"],
                }
            )
            next_id += 1

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(REPO)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
