"""Unit tests of the acquisition engine, input ring and fine estimate, small build."""

import pytest

from test_acq import run_group

# Two antennas and N up to 512, each group in one simulator launch
GROUPS = {
    "acquisition": [
        "test_n512_midway",
        "test_n512_quarter_odd",
        "test_n128_edge",
        "test_n128_negative_edge",
    ],
    "ring": ["test_centres", "test_cut_off", "test_frames", "test_frames_beyond_cut", "test_ces_beyond_cut",
             "test_reset_in_traffic"],
}


@pytest.mark.parametrize("group", GROUPS)
def test_acquire_small(group):
    run_group("small", group, GROUPS[group], {"Small": 1})
