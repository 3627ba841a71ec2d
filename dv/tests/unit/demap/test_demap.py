"""Directed tests of hm_demap on Verilator."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb


@pytest.mark.parametrize("build", ["large"])
def test_demap(build):
    print(f"building hm_demap ({build})", flush=True)
    sources = [RTL / "pkg" / "hm_pkg.sv"] + read_filelist("common.f") + read_filelist("demap/demap.f")
    run_cocotb(
        area=f"eq2/demap_{build}",
        toplevel="hm_demap",
        sources=sources,
        test_module="demap_tb",
    )
