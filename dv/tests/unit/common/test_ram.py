"""RAM wrapper tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("depth", [48])
def test_ram_sp(depth):
    print(f"hm_ram_sp, Depth {depth}", flush=True)
    run_cocotb(
        area=f"common/ram_sp_d{depth}",
        toplevel="hm_ram_sp",
        sources=SOURCES,
        test_module="ram_tb",
        testcase="single_port",
        parameters={"Depth": depth, "Width": 16},
        extra_env={"HM_RAM_DEPTH": str(depth), "HM_RAM_WIDTH": "16"},
    )


@pytest.mark.parametrize("depth", [48])
def test_ram_1r1w(depth):
    print(f"hm_ram_1r1w, Depth {depth}", flush=True)
    run_cocotb(
        area=f"common/ram_1r1w_d{depth}",
        toplevel="hm_ram_1r1w",
        sources=SOURCES,
        test_module="ram_tb",
        testcase="two_port",
        parameters={"Depth": depth, "Width": 16},
        extra_env={"HM_RAM_DEPTH": str(depth), "HM_RAM_WIDTH": "16"},
    )
