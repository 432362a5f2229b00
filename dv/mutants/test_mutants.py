"""Run each mutant of the table against its unit's tests on a copy of the repository.

A mutant is killed when its named test fails on the copy. A copy whose RTL no
longer builds under Verilator lint is not a kill and fails the row, because a
row that does not build has to leave the table. A row listed in
equivalent.tsv is not run against the tests but must be proved equal to the
original module by eqy. Rows of units not named in enabled_units.txt are not
run and are listed by the summary test.
"""

import csv
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
REPO = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
ENABLED = HERE / "enabled_units.txt"
WAIVED = HERE / "waived.tsv"
EQUIVALENT = HERE / "equivalent.tsv"
WORK = REPO / "build" / "mutants"

# Wall-clock guard only; a run that hits it fails the row, it is never a kill
RUN_LIMIT_SECONDS = 1800


def read_rows():
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def enabled_units():
    if not ENABLED.exists():
        return set()
    lines = [line.split("#")[0].strip() for line in ENABLED.read_text().splitlines()]
    return {line for line in lines if line}


def waived_ids():
    if not WAIVED.exists():
        return {}
    with WAIVED.open() as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}


def equivalent_ids():
    if not EQUIVALENT.exists():
        return {}
    with EQUIVALENT.open() as handle:
        return {row["id"]: row["reason"] for row in csv.DictReader(handle, delimiter="\t")}


ROWS = read_rows()
ENABLED_UNITS = enabled_units()
WAIVED_IDS = waived_ids()
EQUIVALENT_IDS = equivalent_ids()
RUN_ROWS = [row for row in ROWS if row["unit"] in ENABLED_UNITS]


def make_copy(row):
    """Copy the sources into build/mutants/<id> and apply the row's fault."""
    copy = WORK / row["id"]
    if copy.exists():
        shutil.rmtree(copy)
    for folder in ("rtl", "dv", "syn", "sw"):
        shutil.copytree(
            REPO / folder,
            copy / folder,
            ignore=shutil.ignore_patterns("__pycache__", "sim_build", "mutants"),
        )
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    original = lines[index]
    if row["old"] not in original:
        pytest.fail(f"{row['id']}: line {row['line']} of {row['file']} no longer holds the old text")
    lines[index] = original.replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return copy


def prove_equivalent(row, copy):
    """Prove with eqy that the mutated module equals the original one."""
    module = Path(row["file"]).stem
    config = copy / f"{row['id']}.eqy"
    config.write_text(
        "[gold]\n"
        f"read_slang -DSYNTHESIS -I{REPO / 'rtl'} {REPO / 'rtl/tcl_pkg.sv'} {REPO / row['file']} "
        f"--top {module}\n"
        f"prep -top {module}\n\n"
        "[gate]\n"
        f"read_slang -DSYNTHESIS -I{copy / 'rtl'} {copy / 'rtl/tcl_pkg.sv'} {copy / row['file']} "
        f"--top {module}\n"
        f"prep -top {module}\n\n"
        "[strategy sat]\n"
        "use sat\n"
        "depth 5\n"
    )
    try:
        result = subprocess.run(
            ["eqy", "-f", config.name],
            cwd=copy,
            capture_output=True,
            text=True,
            timeout=RUN_LIMIT_SECONDS,
        )
    except subprocess.TimeoutExpired:
        pytest.fail(f"{row['id']}: eqy gave no verdict within {RUN_LIMIT_SECONDS} s")
    (copy / "eqy.log").write_text(result.stdout + result.stderr)
    assert result.returncode == 0 and "DONE (PASS" in result.stdout, (
        f"{row['id']} is listed as equivalent but eqy did not prove it: "
        f"{EQUIVALENT_IDS[row['id']]}"
    )


@pytest.mark.parametrize("row", RUN_ROWS, ids=[row["id"] for row in RUN_ROWS])
def test_mutant_killed(row):
    assert len(WAIVED_IDS) <= 2, "at most two mutants may be waived"
    copy = make_copy(row)
    lint = subprocess.run(
        [
            "verilator",
            "--lint-only",
            "-Wno-SYNCASYNCNET",
            "syn/lint_waivers.vlt",
            "-Irtl",
            "-f",
            "rtl/tcl_rc.f",
            "--top-module",
            "tcl_rc_top",
        ],
        cwd=copy,
        capture_output=True,
        text=True,
    )
    if lint.returncode != 0:
        pytest.fail(f"{row['id']}: the mutated RTL does not build:\n{lint.stderr[-2000:]}")
    if row["id"] in EQUIVALENT_IDS:
        prove_equivalent(row, copy)
        return
    # The copies share one compiler cache, with paths taken relative to each copy, so the
    # Verilator runtime and every unchanged module compile once for all mutants.
    env = dict(os.environ)
    env["TCL_BUILD_JOBS"] = "1"
    env["TCL_COVERAGE"] = "0"
    env["CCACHE_DIR"] = str(REPO / "build" / "ccache")
    env["CCACHE_BASEDIR"] = str(copy)
    env["CCACHE_NOHASHDIR"] = "1"
    try:
        result = subprocess.run(
            [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]],
            cwd=copy,
            env=env,
            capture_output=True,
            text=True,
            timeout=RUN_LIMIT_SECONDS,
        )
    except subprocess.TimeoutExpired:
        pytest.fail(f"{row['id']}: no verdict within {RUN_LIMIT_SECONDS} s")
    log = copy / "mutant.log"
    log.write_text(result.stdout + result.stderr)
    killed = result.returncode != 0
    failed = re.findall(r"^FAILED (\S+)", result.stdout, re.M)
    if failed:
        print(f"{row['id']} killed by {failed[0]}")
    if row["id"] in WAIVED_IDS:
        pytest.xfail(f"waived: {WAIVED_IDS[row['id']]}")
    assert killed, f"{row['id']} survived {row['test']}: {row['old']} -> {row['new']}"


def test_mutant_table_complete():
    """Every row names a file and one test that exist, and the table holds rows."""
    assert ROWS, "the mutant table is empty"
    for row in ROWS:
        assert "::" in row["test"], f"{row['id']}: {row['test']} names no single test"
        assert (REPO / row["file"]).exists(), f"{row['id']}: {row['file']} is missing"
    tests = sorted({row["test"] for row in ROWS})
    collected = subprocess.run(
        [sys.executable, "-m", "pytest", "--collect-only", "-q", "-p", "no:cacheprovider", *tests],
        cwd=REPO,
        capture_output=True,
        text=True,
    )
    assert collected.returncode == 0, f"a named test is missing:\n{collected.stdout[-2000:]}"
    found = {line.strip() for line in collected.stdout.splitlines() if "::" in line}
    for test in tests:
        assert test.split("/", 1)[1] in found or test in found, f"{test} was not collected"
    not_run = sorted({row["unit"] for row in ROWS} - ENABLED_UNITS)
    if not_run:
        print("units whose mutants are not run yet: " + ", ".join(not_run))
