"""Test order of the suite, so that the long top-level builds start first."""

TOP = "top/test_top.py::"


def pytest_collection_modifyitems(items):
    # A top-level build is compiled by the first test that needs it while every other test of
    # that build waits on its lock. The first test of each build therefore goes to the front,
    # where pytest-xdist hands one to each worker, and the other top-level tests go to the end,
    # so the unit tests keep the remaining workers busy while the builds compile.
    leading = {}
    for item in items:
        if item.nodeid.startswith(TOP) and hasattr(item, "callspec"):
            leading.setdefault(item.callspec.params["build"].name, item)
    first = list(leading.values())
    chosen = {item.nodeid for item in first}
    units = [item for item in items if not item.nodeid.startswith(TOP)]
    tops = [item for item in items if item.nodeid.startswith(TOP) and item.nodeid not in chosen]
    items[:] = first + units + tops
