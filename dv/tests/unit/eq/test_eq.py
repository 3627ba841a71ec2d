"""Unit testbench of hm_eq on Verilator."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

HERE = __import__("pathlib").Path(__file__).resolve().parent
SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("eq/eq.f"),
           HERE / "hm_eq_build_wrap.sv", RTL.parent / "dv" / "sva" / "hm_eq_slots_sva.sv"]
ANTENNAS = {"large": 4, "small": 2}


@pytest.mark.parametrize("build", ["large", "small"])
def test_eq(build):
    print(f"building hm_eq ({build})", flush=True)
    run_cocotb(
        area=f"snr/eq_{build}",
        toplevel="hm_eq_build_wrap",
        sources=SOURCES,
        test_module="eq_tb",
        parameters={"Small": int(build == "small")},
        extra_env={"HM_EQ_ANTENNAS": str(ANTENNAS[build]), "HM_EQ_BUILD": build},
    )
