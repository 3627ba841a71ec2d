"""Build hm_nco and run its directed tests."""

import pytest
from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("nco/nco.f")]


@pytest.mark.parametrize("build", ["HmBuildLarge"])
def test_nco(build):
    run_cocotb(
        area="front2/nco",
        toplevel="hm_nco",
        sources=SOURCES,
        test_module="nco_tb",
        seed=1,
    )
