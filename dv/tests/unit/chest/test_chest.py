"""Channel estimator tests in both builds."""

import pytest

from hm_runner import RTL, ROOT, read_filelist, run_cocotb

SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    *read_filelist("chest/chest.f"),
    ROOT / "dv" / "tests" / "unit" / "chest" / "hm_chest_tb_wrap.sv",
]


@pytest.mark.parametrize("build", ["large", "small"])
def test_chest(build):
    print(f"hm_chest, {build} build", flush=True)
    run_cocotb(
        area=f"chest/chest_{build}",
        toplevel="hm_chest_tb_wrap",
        sources=SOURCES,
        test_module="chest_tb",
        parameters={"SmallBuild": int(build == "small")},
        extra_env={"HM_CHEST_ANTENNAS": "2" if build == "small" else "4"},
    )
