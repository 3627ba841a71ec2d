"""Test order, worker groups and the make test-full selection."""

import pytest

# Tests that read what an earlier test of the same file wrote run on one worker
SAME_WORKER = ("unit/detect/test_detect.py",)

# Long runs kept for make test-full, each with the tests in make test that keep its case
FULL_ONLY = {
    "top/test_top.py::test_random_initial_state[12]": "every top-level simulation starts from a random initial state "
    "on its own seed, and test_random_initial_state[11] repeats the smoke burst on a third seed",
    "top/test_top.py::test_random_initial_state[13]": "same as seed 12",
    "top/test_reconfig.py::test_r2_short_gap[n128_after_s16-2224]": "test_r2_short_gap[n128_after_s16-1032], "
    "another gap below G_min at which reception is promised",
    "top/test_reconfig.py::test_r2_short_gap[n512_after_s16-0]": "test_r2_short_gap[n128_after_s16-0], "
    "the same gap of none after the same old burst",
    "top/test_block_replay.py::test_store_exact_fill": "test_small_store_exact_fill on the small build, "
    "test_r4_full_store_then_geometry filling the large store, and the unit test_replay[large]",
    "top/test_block_replay.py::test_store_one_over": "test_small_store_one_over on the small build, "
    "and the unit test_replay[large]",
    "top/test_reconfig.py::test_r2_minimum_gap[n512_after_s16]": "test_r2_minimum_gap[n128_after_s16], the same "
    "switch from N = 2048 at the minimum gap to the size with the least latency margin",
    "top/test_reconfig.py::test_r2_minimum_gap[n128_cp32_after_s16]": "test_r2_minimum_gap[n128_after_s16], the "
    "same switch with the shortest prefix, which leaves less margin than CP = 32",
    "top/test_reconfig.py::test_r2_short_gap[n128_after_s16-1000]": "test_r2_short_gap[n128_after_s16-1032] and "
    "[n128_after_s16-0], gaps on both sides of it",
    "top/test_block_replay.py::test_live_burst_during_replay": "test_live_ahead_of_replay_128, a live burst "
    "arriving during a replay at N = 128 with the shortest prefix and full load, and "
    "test_antenna_drop[live_drop_beside_replay]",
    "top/test_reconfig.py::test_antenna_drop[1]": "test_antenna_drop[0] and [3], the same clip drop on the first "
    "and the last lane",
    "top/test_reconfig.py::test_antenna_drop[2]": "same as test_antenna_drop[1]",
    "top/test_top.py::test_commit_one_cycle_before_burst": "test_commit_next_to_candidate, whose commits land "
    "one clock before and in the clock of the candidate, the commit-atomicity proof of make formal and its bound "
    "assertion in every top-level build",
    "top/test_drop_symbol.py::test_drop_symbol[late_last_vector_block]": "test_drop_symbol[late_mid_symbol_block], "
    "the same stored burst with the drop inside the frame, and test_drop_symbol[late_last_vectors] at the frame's end",
    "top/test_drop_symbol.py::test_drop_symbol[late_mid_symbol_2048]": "test_drop_symbol[late_mid_symbol], the "
    "same drop inside an on-time frame at N = 128",
    "top/test_drop_symbol.py::test_drop_symbol[late_last_vectors_2048]": "test_drop_symbol[late_last_vectors], "
    "the same drop at N = 128",
    "top/test_drop_symbol.py::test_drop_symbol[late_mid_symbol_2048_block]": "test_drop_symbol[late_mid_symbol_block], "
    "the same drop in a stored burst at N = 128",
    "top/test_drop_symbol.py::test_drop_symbol[late_last_vectors_2048_block]": "same as "
    "test_drop_symbol[late_mid_symbol_2048_block]",
}

# Unit tests whose small-build runs go to make test-full. The large-build run
# of each keeps the case, and test_small_build_smoke, test_small_store_one_over
# and test_small_store_exact_fill run the small build at the top level.
SMALL_BUILD_FULL_ONLY = (
    "unit/chest/test_chest.py::test_chest",
    "unit/ctrl/test_ctrl.py::test_ctrl",
    "unit/eq/test_eq.py::test_eq",
    "unit/fft/test_fft.py::test_scheduler",
    "unit/fft/test_fft.py::test_transform",
    "unit/fft/test_fft_sched.py::test_sched_replay",
    "unit/fft/test_fft_sched.py::test_sched_shift",
    "unit/replay/test_replay.py::test_replay",
)

# Top-level simulations, as opposed to the model self-tests beside them
TOP_SIMULATIONS = (
    "top/test_block_replay.py",
    "top/test_burst_onset.py",
    "top/test_cover_cross.py",
    "top/test_cut_storm.py",
    "top/test_drop.py",
    "top/test_drop_symbol.py",
    "top/test_holdoff.py",
    "top/test_latency.py",
    "top/test_open_burst.py",
    "top/test_own_symbols.py",
    "top/test_plateau.py",
    "top/test_reconfig.py",
    "top/test_recut.py",
    "top/test_release.py",
    "top/test_signal.py",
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
    "top/test_top.py::test_target1_acquisition",
    "top/test_top.py::test_target2_fine_offset",
    "top/test_cover_cross.py::test_cover_cross[n2048",
    "top/test_cover_cross.py::test_cover_cross[n1024",
    "top/test_release.py::test_mask_activation",
    "unit/acq/test_acq.py",
    "unit/fft/test_fft.py::test_scheduler[sched_just_in_time",
    "unit/detect/test_detect.py",
    "unit/fft/test_fft.py",
)


def relative_id(item):
    return item.nodeid.split("dv/tests/", 1)[-1]


def full_only(name):
    if name in FULL_ONLY:
        return True
    function, _, case = name.partition("[")
    return function in SMALL_BUILD_FULL_ONLY and (case == "small]" or case.endswith("-small]"))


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
        if full_only(name):
            item.add_marker(pytest.mark.full)

    # Keep collection order within equal keys
    items.sort(key=order_key)


def pytest_configure(config):
    config.addinivalue_line("markers", "full: long run that only make test-full runs")
