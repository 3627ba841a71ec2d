"""Last-burst registers and rotation check of hm_top on Verilator, and the rotation rule of the model."""

import pytest

from hm_model import chest
from hm_runner import BUILD, run_cocotb
from test_top import top_sources

CONTROL_BRANCH = "the last-closed-burst registers, REPLAY_STATUS and the rotation check are not in this RTL yet"


def run_status(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="status_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_{testcase}",
    )


@pytest.mark.parametrize("fft_log2, cp_len", [(7, 8), (7, 32), (9, 32), (11, 128), (11, 512)])
def test_rotation_limit_boundary(fft_log2, cp_len):
    cfg = {"fft_log2": fft_log2, "cp_len": cp_len}
    limit = cp_len << (31 - fft_log2)
    print(f"N = {1 << fft_log2}, CP = {cp_len}: limit {limit} of 2^32 turn")
    assert chest.rotation_limit(cfg) == limit
    assert not chest.rotation_fails(limit, cfg) and not chest.rotation_fails(-limit, cfg)
    assert chest.rotation_fails(limit + 1, cfg) and chest.rotation_fails(-limit - 1, cfg)


@pytest.mark.xfail(strict=False, reason=CONTROL_BRANCH)
def test_lb_result_after_preemption():
    run_status("lb_result_after_preemption")


@pytest.mark.xfail(strict=False, reason=CONTROL_BRANCH)
def test_rotation_check():
    run_status("rotation_check")
