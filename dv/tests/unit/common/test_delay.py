"""Delay line tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("depth", [0, 3])
def test_delay(depth):
    print(f"hm_delay, Depth {depth}", flush=True)
    run_cocotb(
        area=f"common/delay_d{depth}",
        toplevel="hm_delay",
        sources=SOURCES,
        test_module="delay_tb",
        testcase="data_delay",
        parameters={"Width": 8, "Depth": depth},
        extra_env={"HM_DELAY_DEPTH": str(depth), "HM_DELAY_WIDTH": "8"},
    )


@pytest.mark.parametrize("depth", [4])
def test_valid_delay(depth):
    print(f"hm_valid_delay, Depth {depth}", flush=True)
    run_cocotb(
        area=f"common/valid_delay_d{depth}",
        toplevel="hm_valid_delay",
        sources=SOURCES,
        test_module="delay_tb",
        testcase="valid_delay_with_reset",
        parameters={"Width": 3, "Depth": depth},
        extra_env={"HM_DELAY_DEPTH": str(depth), "HM_DELAY_WIDTH": "3"},
    )
