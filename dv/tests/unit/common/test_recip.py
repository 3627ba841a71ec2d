"""Reciprocal and normalizer tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("width", [16])
def test_recip(width):
    print(f"hm_recip, Width {width}, every divisor", flush=True)
    run_cocotb(
        area=f"common/recip_w{width}",
        toplevel="hm_recip",
        sources=SOURCES,
        test_module="recip_tb",
        testcase=["recip_every_divisor", "recip_reset_in_flight"],
        parameters={"Width": width},
        extra_env={"HM_RECIP_WIDTH": str(width)},
    )


@pytest.mark.parametrize("width", [16, 34])
def test_normalize(width):
    print(f"hm_normalize, Width {width}", flush=True)
    run_cocotb(
        area=f"common/normalize_w{width}",
        toplevel="hm_normalize",
        sources=SOURCES,
        test_module="recip_tb",
        testcase=["normalize_values", "normalize_reset_in_flight"],
        parameters={"Width": width},
        extra_env={"HM_RECIP_WIDTH": str(width)},
    )
