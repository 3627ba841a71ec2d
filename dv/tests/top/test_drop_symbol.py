"""Mid-symbol drop and preemption tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

CASES = [
    "late_mid_symbol",
    "late_last_vectors",
    "late_after_window",
    "late_mid_symbol_block",
    "clip_mid_symbol",
    "preempt_fallback_at_frame_start",
    "preempt_stored_at_frame_start",
    "preempt_stored_in_last_vector",
    "preempt_stored_in_second_last_vector",
    "late_last_vector_block",
    "late_mid_symbol_2048",
    "late_last_vectors_2048",
    "late_mid_symbol_2048_block",
    "late_last_vectors_2048_block",
    "preempt_held_in_last_vector",
    pytest.param("preempt_held_in_last_vector_2048", marks=pytest.mark.full),
]


@pytest.mark.parametrize("testcase", CASES)
def test_drop_symbol(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="drop_symbol_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_drop_symbol_{testcase}",
    )
