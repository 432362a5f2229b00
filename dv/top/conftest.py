"""Shows the TARGET lines of top-level tests that failed as expected."""


def pytest_terminal_summary(terminalreporter):
    # pytest hides the output of an expected failure, but a missed target still has a figure
    for report in terminalreporter.stats.get("xfailed", []):
        for line in report.capstdout.splitlines():
            if line.startswith("TARGET "):
                terminalreporter.write_line(line)
