"""Test order, worker groups and the make test-full selection."""

import pytest

# Tests that read what an earlier test of the same file wrote run on one worker
SAME_WORKER = ("unit/detect/test_detect.py",)

# Long runs kept for make test-full, each with the test in make test that keeps its case
FULL_ONLY = {}

# Longest runs first, so that no worker starts one near the end
LONG_FIRST = ()


def relative_id(item):
    return item.nodeid.split("dv/tests/", 1)[-1]


def pytest_collection_modifyitems(config, items):
    for item in items:
        name = relative_id(item)
        path = name.split("::", 1)[0]
        if path in SAME_WORKER:
            item.add_marker(pytest.mark.xdist_group(path))
        if name in FULL_ONLY:
            item.add_marker(pytest.mark.full)

    # Sort by the rank in LONG_FIRST, keeping collection order otherwise
    def rank(item):
        name = relative_id(item)
        for position, prefix in enumerate(LONG_FIRST):
            if name.startswith(prefix):
                return position
        return len(LONG_FIRST)

    items.sort(key=rank)


def pytest_configure(config):
    config.addinivalue_line("markers", "full: long run that only make test-full runs")
