"""Build hm_replay in both builds and run its tests."""

import pytest
from hm_runner import RTL, read_filelist, run_cocotb

HERE = __import__("pathlib").Path(__file__).resolve().parent
SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("replay/replay.f"),
           HERE / "hm_replay_tb.sv"]


@pytest.mark.parametrize("build", ["large", "small"])
def test_replay(build):
    run_cocotb(
        area=f"replay/{build}",
        toplevel="hm_replay_tb",
        sources=SOURCES,
        test_module="replay_tb",
        parameters={"Small": int(build == "small")},
        seed=1,
        extra_env={"HM_REPLAY_BUILD": build},
    )
