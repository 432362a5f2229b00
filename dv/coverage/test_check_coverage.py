"""Coverage checker on hand-written data files, without a simulation."""

import re
import sys

import pytest

import check_coverage as checker

ARB = "rtl/port/tcl_tx_arb.sv"
ROUTER = "rtl/p2p/tcl_p2p_router.sv"
UNIT = "tb_tx_path.u_dut"
TOP = "tcl_tb_top.u_dut.gen_port[0].u_port.u_tx_arb"


def point(source, line, hits, comment="block", column=3, hierarchy=TOP):
    kind = "line" if comment == "block" else "branch"
    fields = {"f": source, "l": line, "n": column, "t": kind, "page": f"v_{kind}/tcl_tx_arb",
              "o": comment, "S": line, "h": hierarchy}
    return "C '" + "".join(f"\x01{key}\x02{value}" for key, value in fields.items()) + f"' {hits}"


def absolute(source):
    return str(checker.REPO / source)


@pytest.fixture
def check(tmp_path, monkeypatch):
    """Run the checker on runs given as {suite: [lines of one data file, ...]}."""
    monkeypatch.setattr(checker, "SUITES", ["top", "unit"])
    monkeypatch.setattr(checker, "COVER_SOURCES", [])
    monkeypatch.setattr(checker, "KNOWN_MISSES", tmp_path / "known_misses.tsv")
    monkeypatch.setattr(checker, "EXCLUSIONS", tmp_path / "exclusions.tsv")
    (tmp_path / "known_misses.tsv").write_text("kind\tfile\tname\tfloor\treason\n")

    def run(runs, exclusions=()):
        rows = ["file\tfirst\tlast\treason"] + ["\t".join(map(str, row)) for row in exclusions]
        (tmp_path / "exclusions.tsv").write_text("\n".join(rows) + "\n")
        data = tmp_path / "data"
        for suite, files in runs.items():
            (data / suite).mkdir(parents=True)
            for number, records in enumerate(files):
                (data / suite / f"run{number}.want").write_text("")
                if records is not None:
                    text = "\n".join([checker.HEADER] + records) + "\n"
                    (data / suite / f"run{number}.dat").write_text(text)
        monkeypatch.setattr(sys, "argv", ["check_coverage.py", str(data), str(tmp_path / "out")])
        try:
            checker.main()
            code = 0
        except SystemExit as stop:
            code = stop.code
        summary = tmp_path / "out" / "summary.txt"
        counts = {}
        for row in summary.read_text().splitlines() if summary.exists() else []:
            match = re.match(r"(rtl/\S+)\s+(\d+)/(\d+)\s+\S+\s+(\d+)/(\d+)", row)
            if match:
                counts[match[1]] = tuple(int(value) for value in match.groups()[1:])
        return code, counts

    return run


def test_absolute_and_relative_spellings_merge(check, tmp_path):
    # A unit's hit marks the top-level line, and one point written both ways stays one point
    unit = [point(absolute(ARB), 10, 3, hierarchy=UNIT), point(absolute(ARB), 20, 2, "if", 5)]
    top = [point(ARB, 10, 0), point(ARB, 20, 0, "if", 5), point(ARB, 20, 4, "else", 9)]
    code, counts = check({"top": [top], "unit": [unit]})
    assert counts[ARB] == (2, 2, 3, 4)
    assert (tmp_path / "out" / "merged.info").read_text().count(f"SF:{ARB}\n") == 1
    assert code == 1


def test_full_data_passes(check):
    unit = [point(absolute(ARB), 15, 3, hierarchy=UNIT)]
    top = [point(ARB, 10, 1), point(ARB, 11, 2, "if", 5), point(ARB, 11, 1, "else", 9)]
    code, counts = check({"top": [top], "unit": [unit]})
    assert counts[ARB] == (3, 3, 2, 2)
    assert code == 0


def test_unit_branch_never_stands_for_top_level_instance(check):
    unit = [point(absolute(ARB), 40, 5, "if", 5, UNIT), point(absolute(ARB), 40, 5, "else", 9, UNIT)]
    top = [point(ARB, 40, 0, "if", 5), point(ARB, 40, 0, "else", 9)]
    code, counts = check({"top": [top], "unit": [unit]})
    assert counts[ARB] == (1, 1, 2, 4)
    assert code == 1


def test_hit_in_one_file_never_counts_for_another(check):
    unit = [point(absolute(ARB), 10, 7, hierarchy=UNIT),
            point(absolute(ARB), 12, 7, "if", 5, UNIT), point(absolute(ARB), 12, 7, "else", 9, UNIT)]
    top = [point(ROUTER, 10, 0), point(ROUTER, 12, 0, "if", 5), point(ROUTER, 12, 0, "else", 9)]
    code, counts = check({"top": [top], "unit": [unit]})
    assert counts[ARB] == (2, 2, 2, 2)
    assert counts[ROUTER] == (0, 2, 0, 2)
    assert code == 1


@pytest.mark.parametrize("bad", ["garbage", "C 'no fields' 4", point(ARB, 10, 1)[:-2] + "x",
                                 point(ARB, 10, 1).replace("\x01l\x0210", "\x01l\x02ten")])
def test_unparsed_line_fails(check, capsys, bad):
    top = [point(ARB, 10, 1), bad, point(ARB, 11, 1, "if", 5), point(ARB, 11, 1, "else", 9)]
    code, counts = check({"top": [top], "unit": [[point(ARB, 10, 1, hierarchy=UNIT)]]})
    assert code == 1
    assert "unparsed line 3 of" in capsys.readouterr().err


def test_exclusion_of_no_line_fails(check, capsys):
    top = [point(ARB, 10, 1), point(ARB, 11, 1, "if", 5), point(ARB, 11, 1, "else", 9),
           point(ARB, 30, 0)]
    code, counts = check({"top": [top], "unit": [[point(ARB, 10, 1, hierarchy=UNIT)]]},
                         [(ARB, 30, 30, "never reached"), (ARB, 500, 510, "no such line")])
    assert counts[ARB] == (2, 2, 4, 4)
    assert code == 1
    errors = capsys.readouterr().err
    assert f"exclusion {ARB} 500-510 matches no coverage point" in errors
    assert f"exclusion {ARB} 30-30" not in errors


def test_missing_data_file_fails(check, capsys):
    top = [point(ARB, 10, 1), point(ARB, 11, 1, "if", 5), point(ARB, 11, 1, "else", 9)]
    code, counts = check({"top": [top, None], "unit": [[point(ARB, 10, 1, hierarchy=UNIT)]]})
    assert code == 1
    assert "missing coverage file top/run1.dat" in capsys.readouterr().err


def test_file_outside_repository_fails(check, capsys):
    top = [point(ARB, 10, 1), point(ARB, 11, 1, "if", 5), point(ARB, 11, 1, "else", 9)]
    unit = [point("/elsewhere/" + ARB, 10, 1, hierarchy=UNIT)]
    code, counts = check({"top": [top], "unit": [unit]})
    assert code == 1
    assert f"names a file outside the repository: /elsewhere/{ARB}" in capsys.readouterr().err
