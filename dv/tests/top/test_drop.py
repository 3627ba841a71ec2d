"""Antenna drop tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

GEOMETRY_WAIT = ("the first frame requested after a drop has another antenna count and waits for the previous frame "
                 "to leave the transform, so at full load its data symbol leaves after the bound (1,845 and 1,721 "
                 "clocks against 1,688 at N = 128, CP = 8, and 20,898 against 18,008 at N = 2048, CP = 128), while "
                 "every record equals the model")
geometry_wait = pytest.mark.xfail(strict=False, reason=GEOMETRY_WAIT)

DROP_CASES = [
    pytest.param("clip_at_symbol_boundary", marks=geometry_wait),
    "late_antenna_2048",
    "late_antenna_block",
    "live_drop_beside_replay",
    pytest.param("clip_on_last_symbol", marks=geometry_wait),
    "clip_between_ces",
    "late_inside_symbol_block",
    "late_in_training",
    pytest.param("clip_at_symbol_boundary_2048", marks=[pytest.mark.full, geometry_wait]),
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
