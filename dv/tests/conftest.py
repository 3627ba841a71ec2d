"""Test order, worker groups and the make test-full selection."""

import pytest

# Tests that read what an earlier test of the same file wrote run on one worker
SAME_WORKER = ("unit/detect/test_detect.py",)

# Long runs kept for make test-full, each with the tests in make test that keep its case
FULL_ONLY = {}

# Top-level simulations, as opposed to the model self-tests beside them
TOP_SIMULATIONS = (
    "top/test_block_replay.py",
    "top/test_drop.py",
    "top/test_latency.py",
    "top/test_reconfig.py",
    "top/test_stall.py",
    "top/test_status.py",
    "top/test_top.py",
    "top/test_tracking.py",
    "top/test_tracking_drift.py",
    "top/test_tracking_loop.py",
)

# One test of each top-level build goes first, so that both builds start at once
LEADS = (
    "top/test_reconfig.py::test_target4_reconfiguration[0]",
    "top/test_block_replay.py::test_small_store_one_over",
)

# Longest runs in their group first, so that no worker starts one near the end
LONG_FIRST = (
    "top/test_tracking.py::test_target3_evm",
    "top/test_top.py::test_random_bursts_all_modulations",
    "top/test_tracking_drift.py::test_window_drift_scaled",
    "top/test_top.py::test_commit_one_cycle_before_burst",
    "top/test_top.py::test_target1_acquisition",
    "top/test_top.py::test_target2_fine_offset",
    "unit/acq/test_acq.py",
    "unit/fft/test_fft.py::test_scheduler[sched_just_in_time",
    "unit/detect/test_detect.py",
    "unit/fft/test_fft.py",
)


def relative_id(item):
    return item.nodeid.split("dv/tests/", 1)[-1]


def order_key(item):
    """Leads, unit tests, top-level simulations, then model self-tests; longest first in each."""
    name = relative_id(item)
    path = name.split("::", 1)[0]
    if name in LEADS:
        group = 0
    elif path.startswith("unit/"):
        group = 1
    elif path in TOP_SIMULATIONS:
        group = 2
    else:
        group = 3
    rank = next((position for position, prefix in enumerate(LONG_FIRST) if name.startswith(prefix)), len(LONG_FIRST))
    return group, rank


def pytest_collection_modifyitems(config, items):
    for item in items:
        name = relative_id(item)
        path = name.split("::", 1)[0]
        if path in SAME_WORKER:
            item.add_marker(pytest.mark.xdist_group(path))
        if name in FULL_ONLY:
            item.add_marker(pytest.mark.full)

    # Keep collection order within equal keys
    items.sort(key=order_key)


def pytest_configure(config):
    config.addinivalue_line("markers", "full: long run that only make test-full runs")
