"""Cut storm tests of hm_top on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_storm(testcase, name, **env):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="cut_storm_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0", **{key: str(value) for key, value in env.items()}},
        test_dir=BUILD / "top" / f"run_{name}",
    )


# N = 512 keeps the case in make test, because N = 2048 runs for more than five minutes
@pytest.mark.parametrize("fft_log2", [9, pytest.param(11, marks=pytest.mark.full)])
def test_cut_storm(fft_log2):
    run_storm("cut_storm", f"cut_storm_{fft_log2}", HM_STORM_LOG2=fft_log2)
