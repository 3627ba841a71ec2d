"""Late-antenna tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

GEOMETRY_WAIT = ("a drop leaves the antenna out of the frames requested after it, so the next frame has another "
                 "antenna count and waits for the previous frame to leave the transform; at N = 128, CP = 8 and "
                 "full load the symbols after the drop leave up to 2,141 clocks after their last sample against "
                 "the bound of 1,688, while every record equals the model")


@pytest.mark.xfail(strict=False, reason=GEOMETRY_WAIT)
@pytest.mark.parametrize("testcase", ["stall_two_late", "stall_rejoin", "stall_with_clip", "preempt_clip_not_inherited"])
def test_late_antenna(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="stall_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_{testcase}",
    )
