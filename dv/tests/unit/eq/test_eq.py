"""Unit testbench of hm_eq on Verilator."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("eq/eq.f")]


@pytest.mark.parametrize("build", ["large"])
def test_eq(build):
    print(f"building hm_eq ({build})", flush=True)
    run_cocotb(
        area=f"eq2/eq_{build}",
        toplevel="hm_eq",
        sources=SOURCES,
        test_module="eq_tb",
    )
