"""Multiplier and complex multiplier tests."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


def test_mult():
    print("hm_mult 12 x 17", flush=True)
    run_cocotb(
        area="common/mult",
        toplevel="hm_mult",
        sources=SOURCES,
        test_module="arith_tb",
        testcase="real_products",
        parameters={"AWidth": 12, "BWidth": 17},
        extra_env={"HM_A_WIDTH": "12", "HM_B_WIDTH": "17"},
    )


@pytest.mark.parametrize("conjugate", [0, 1])
def test_cmult(conjugate):
    print(f"hm_cmult, Conjugate {conjugate}", flush=True)
    widths = {"AWidth": 12, "BWidth": 14, "OutWidth": 14, "Shift": 11, "Conjugate": conjugate}
    run_cocotb(
        area=f"common/cmult_c{conjugate}",
        toplevel="hm_cmult",
        sources=SOURCES,
        test_module="arith_tb",
        testcase="complex_products",
        parameters=widths,
        extra_env={
            "HM_A_WIDTH": "12",
            "HM_B_WIDTH": "14",
            "HM_OUT_WIDTH": "14",
            "HM_SHIFT": "11",
            "HM_CONJUGATE": str(conjugate),
        },
    )
