"""Latency measurements of hm_top at full load on Verilator."""

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def test_full_load_latency():
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="latency_tests",
        parameters={"Build": 0},
        testcase="full_load_latency",
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / "run_full_load_latency",
    )
