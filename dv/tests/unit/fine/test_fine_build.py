"""hm_fine as the top of a build takes the build of the file list's define."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

# Define of each file list and the antennas of its build
BUILDS = {
    "small": ({"HM_BUILD_SMALL": 1}, 2),
    "reduced": ({"HM_BUILD_REDUCED": 1}, 2),
}


@pytest.mark.parametrize("build", list(BUILDS))
def test_fine_build(build):
    defines, antennas = BUILDS[build]
    print(f"building hm_fine with the {build} define, {antennas} antennas expected", flush=True)
    run_cocotb(
        area=f"fine_build/{build}",
        toplevel="hm_fine",
        sources=[RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("fine/fine.f")],
        test_module="fine_build_tb",
        defines=defines,
        extra_env={"HM_ANTENNAS": str(antennas)},
    )
