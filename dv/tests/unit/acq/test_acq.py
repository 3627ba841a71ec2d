"""Unit tests of the acquisition engine, input ring and fine estimate."""

from pathlib import Path

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent


def sources():
    return [
        RTL / "pkg" / "hm_pkg.sv",
        *read_filelist("common.f"),
        *read_filelist("acq/acq.f"),
        *read_filelist("fine/fine.f"),
        HERE / "hm_acq_tb.sv",
    ]


@pytest.mark.parametrize(
    "testcase",
    [
        "test_n512_midway",
        "test_n512_quarter_odd",
        "test_n128_edge",
        "test_n128_negative_edge",
        "test_n2048",
        "test_centres",
        "test_cut_off",
        "test_frames",
        "test_reset_in_traffic",
    ],
)
def test_acquire(testcase):
    run_cocotb(
        area="acq/large",
        toplevel="hm_acq_tb",
        sources=sources(),
        test_module="acq_tb",
        testcase=testcase,
    )
