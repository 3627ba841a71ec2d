"""Held-off output tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_holdoff(testcase, name=None, **env):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="holdoff_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0", **env},
        test_dir=BUILD / "top" / f"run_{name or testcase}",
    )


@pytest.mark.parametrize("case", ["four", "two"])
def test_live_during_replay_half_rate(case):
    run_holdoff("live_during_replay_half_rate", f"half_rate_{case}", HM_HOLDOFF_CASE=case)


@pytest.mark.parametrize("case", ["replay", "live"])
def test_ring_overrun_block(case):
    run_holdoff("ring_overrun_block", f"ring_overrun_{case}", HM_OVERRUN_CASE=case)
