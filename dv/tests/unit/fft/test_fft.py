"""Build and run the hm_fft unit tests on Verilator."""

import os
import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "tb"))

from hm_runner import RTL, read_filelist, run_cocotb  # noqa: E402

SOURCES = (
    [RTL / "pkg" / "hm_pkg.sv"]
    + read_filelist("common.f")
    + read_filelist("fft/fft.f")
    + [HERE / "tb_hm_fft.sv"]
)

TRANSFORM_TESTS = [
    "transform_sizes_and_antennas",
    "transform_gaussian_and_small",
    "transform_geometry_changes",
    "transform_reset_mid_frame",
    "transform_dropped_frames",
    "transform_combining_set",
    "transform_drop_records_held",
]
SCHEDULER_TESTS = [
    "sched_just_in_time",
    "sched_credits",
    "sched_chest_wait",
    "sched_chest_early",
    "sched_cut",
    "sched_cut_last_vector",
    "sched_two_bursts",
    "sched_lead_per_burst",
    "sched_geometry_wait",
    "sched_reset_mid_burst",
]


def run(build, testcase):
    small = build == "small"
    run_cocotb(
        area=f"fft/{build}",
        toplevel="tb_hm_fft",
        sources=SOURCES,
        test_module="fft_tb",
        parameters={"Small": int(small)},
        testcase=testcase,
        seed=7,
        extra_env={
            "HM_SMALL": "1" if small else "0",
            "HM_FULL": os.environ.get("HM_FULL", "0"),
        },
    )


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", TRANSFORM_TESTS)
def test_transform(build, testcase):
    run(build, testcase)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", SCHEDULER_TESTS)
def test_scheduler(build, testcase):
    run(build, testcase)
