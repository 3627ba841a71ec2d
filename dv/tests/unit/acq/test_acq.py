"""Unit tests of the acquisition engine, input ring and fine estimate, large build."""

import os
from pathlib import Path

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
FULL = os.environ.get("HM_FULL") == "1"

# Each group runs in one simulator launch to save the start-up time. The
# long N = 2048 case runs only in full runs. The short variant keeps the
# N = 2048 acquisition, window and pair stream in every run.
GROUPS = {
    "acquisition": [
        "test_n512_midway",
        "test_n512_quarter_odd",
        "test_n128_edge",
        "test_n128_negative_edge",
        "test_n1024",
        "test_n2048_short",
        "test_equal_hypotheses",
        "test_empty_norms",
    ],
    "ring": ["test_centres", "test_cut_off", "test_frames", "test_frames_beyond_cut", "test_ces_beyond_cut",
             "test_reset_in_traffic"],
}
if FULL:
    GROUPS["full"] = ["test_n2048"]


def sources():
    return [
        RTL / "pkg" / "hm_pkg.sv",
        *read_filelist("common.f"),
        *read_filelist("acq/acq.f"),
        *read_filelist("fine/fine.f"),
        HERE / "hm_acq_tb.sv",
    ]


def run_group(build, group, cases, parameters=None):
    """Run one group of cocotb tests on the given build in one launch."""
    print(f"hm_acq {build} build, {group}: {', '.join(cases)}", flush=True)
    run_cocotb(
        area=f"backfix/acq_{build}",
        toplevel="hm_acq_tb",
        sources=sources(),
        test_module="acq_tb",
        testcase=cases,
        parameters=parameters or {},
    )


@pytest.mark.parametrize("group", [pytest.param(g, marks=pytest.mark.full) if g == "full" else g for g in GROUPS])
def test_acquire(group):
    run_group("large", group, GROUPS[group])
