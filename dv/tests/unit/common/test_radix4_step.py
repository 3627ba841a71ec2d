"""Radix-4 division step tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("width", [35, 65])
def test_radix4_step(width):
    print(f"hm_radix4_step, Width {width}", flush=True)
    run_cocotb(
        area=f"common/radix4_step_w{width}",
        toplevel="hm_radix4_step",
        sources=SOURCES,
        test_module="radix4_step_tb",
        parameters={"Width": width},
        extra_env={"HM_RADIX4_WIDTH": str(width)},
    )
