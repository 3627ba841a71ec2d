"""Iterative divider tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("width", [72, 9])
def test_divider(width):
    print(f"hm_divider, Width {width}", flush=True)
    run_cocotb(
        area=f"common/divider_w{width}",
        toplevel="hm_divider",
        sources=SOURCES,
        test_module="divider_tb",
        parameters={"Width": width},
        extra_env={"HM_DIVIDER_WIDTH": str(width)},
    )
