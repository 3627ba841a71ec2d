"""Late-antenna tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


@pytest.mark.parametrize("testcase", [
    "stall_two_late",
    "stall_rejoin",
    "stall_with_clip",
    "stall_block_replay",
    "preempt_clip_not_inherited",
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
