"""Open-burst tests of hm_top on Verilator, on both builds."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_open_burst(testcase, build):
    area = "large" if build == 0 else "small"
    run_cocotb(
        area=f"top/{area}",
        toplevel="hm_tb_top",
        sources=top_sources(build),
        test_module="open_burst_tests",
        parameters={"Build": build},
        testcase=testcase,
        extra_env={"HM_BUILD": str(build)},
        test_dir=BUILD / "top" / f"run_{testcase}_{area}",
    )


@pytest.mark.parametrize("build", [0, 1], ids=["large", "small"])
def test_three_bursts_held(build):
    run_open_burst("three_bursts_held", build)


def test_many_bursts_held():
    run_open_burst("many_bursts_held", 0)
