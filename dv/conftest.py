"""Test order of the suite, so that the long top-level builds start first."""

import pytest

TOP = "top/test_top.py::"


# After the marker selection, so the front holds only tests that run
@pytest.hookimpl(trylast=True)
def pytest_collection_modifyitems(items):
    # A top-level build is compiled by the first test that needs it while every other test of
    # that build waits on its lock. The first test of each build therefore goes to the front,
    # each followed by one unit test, so that pytest-xdist's chunks of two (make test passes
    # --maxschedchunk 2) hand every build to a worker of its own. The other top-level tests go
    # to the end, so the unit tests keep the remaining workers busy while the builds compile.
    leading = {}
    for item in items:
        if item.nodeid.startswith(TOP) and hasattr(item, "callspec"):
            leading.setdefault(item.callspec.params["build"].name, item)
    chosen = {item.nodeid for item in leading.values()}
    units = [item for item in items if not item.nodeid.startswith(TOP)]
    tops = [item for item in items if item.nodeid.startswith(TOP) and item.nodeid not in chosen]
    front = []
    for item in leading.values():
        front.append(item)
        if units:
            front.append(units.pop(0))
    items[:] = front + units + tops
