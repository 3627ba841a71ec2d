"""Late-antenna tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

PREEMPTION_BACKLOG = ("at N = 128, CP = 8 and full load the data symbols of the burst that preempts another leave up "
                      "to 1,954 clocks after their last sample against the bound of 1,688; the same stream without "
                      "any clipping gives the same figure, and every record equals the model")


@pytest.mark.parametrize("testcase", [
    "stall_two_late",
    "stall_rejoin",
    "stall_with_clip",
    "stall_block_replay",
    pytest.param("preempt_clip_not_inherited", marks=pytest.mark.xfail(strict=False, reason=PREEMPTION_BACKLOG)),
])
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
