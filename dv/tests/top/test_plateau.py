"""Detector plateau rule tests of hm_top on Verilator."""

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_plateau(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="plateau_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_{testcase}",
    )


def test_reset_detector_latency():
    run_plateau("reset_detector_latency")


def test_plateau_commit_rule():
    run_plateau("plateau_commit_rule")
