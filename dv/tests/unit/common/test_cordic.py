"""CORDIC tests in both modes."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]


@pytest.mark.parametrize(
    "vectoring,width,stages",
    [(1, 18, 16), (0, 18, 16), (1, 27, 16), (0, 16, 12)],
)
def test_cordic(vectoring, width, stages):
    mode = "vectoring" if vectoring else "rotation"
    print(f"hm_cordic {mode}, Width {width}, Stages {stages}", flush=True)
    run_cocotb(
        area=f"common/cordic_v{vectoring}_w{width}_s{stages}",
        toplevel="hm_cordic",
        sources=SOURCES,
        test_module="cordic_tb",
        parameters={"Width": width, "Stages": stages, "Vectoring": vectoring},
        extra_env={
            "HM_CORDIC_WIDTH": str(width),
            "HM_CORDIC_STAGES": str(stages),
            "HM_CORDIC_VECTORING": str(vectoring),
        },
    )
