"""Build hm_fft_sched alone and run its window shift tests."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "tb"))

from hm_runner import RTL, read_filelist, run_cocotb  # noqa: E402

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), RTL / "fft" / "hm_fft_sched.sv"]

SHIFT_TESTS = [
    "shift_later_and_earlier",
    "shift_under_backpressure",
    "shift_dropped_with_burst",
    "shift_reset_mid_burst",
    "shift_near_decision",
]


@pytest.mark.parametrize("testcase", SHIFT_TESTS)
def test_sched_shift(testcase):
    run_cocotb(
        area="fft/sched",
        toplevel="hm_fft_sched",
        sources=SOURCES,
        test_module="sched_shift_tb",
        testcase=testcase,
        seed=3,
    )
