"""Antenna drop tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

DROP_CASES = [
    "clip_at_symbol_boundary",
    "late_antenna_2048",
    "late_antenna_block",
    "live_drop_beside_replay",
    "clip_on_last_symbol",
    "clip_between_ces",
    "late_inside_symbol_block",
    "late_in_training",
    pytest.param("clip_at_symbol_boundary_2048", marks=pytest.mark.full),
    pytest.param("live_drop_beside_replay_2048", marks=pytest.mark.full),
]


@pytest.mark.parametrize("testcase", DROP_CASES)
def test_antenna_drop(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="drop_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_drop_{testcase}",
    )
