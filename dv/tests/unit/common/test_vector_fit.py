"""Vector fit tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize("in_width", [46, 12])
def test_vector_fit(in_width):
    print(f"hm_vector_fit, InWidth {in_width}, OutWidth 18", flush=True)
    run_cocotb(
        area=f"common/vector_fit_{in_width}",
        toplevel="hm_vector_fit",
        sources=SOURCES,
        test_module="vector_fit_tb",
        parameters={"InWidth": in_width, "OutWidth": 18},
        extra_env={"HM_IN_WIDTH": str(in_width), "HM_OUT_WIDTH": "18"},
    )
