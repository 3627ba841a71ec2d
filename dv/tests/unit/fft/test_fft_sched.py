"""Build hm_fft_sched alone on both builds and run its window shift, replay and burst queue tests."""

import sys
from pathlib import Path

import pytest

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parents[2] / "tb"))

from hm_runner import RTL, read_filelist, run_cocotb  # noqa: E402

SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    RTL / "fft" / "hm_fft_sched_replay.sv",
    RTL / "fft" / "hm_fft_sched.sv",
    HERE / "sched_tb_wrap.sv",
]

SHIFT_TESTS = [
    "shift_later_and_earlier",
    "shift_under_backpressure",
    "shift_dropped_with_burst",
    "shift_reset_mid_burst",
    "shift_near_decision",
]

REPLAY_TESTS = [
    "replay_free_slots",
    "replay_credit",
    "replay_bank_wait",
    "replay_geometry",
    "replay_withdrawn_after_cut",
    "replay_credit_split",
    "replay_last_credit_ces1",
    "replay_live_full_load",
    "replay_chest_early",
    "replay_two_per_period",
    "replay_live_drop",
    "replay_live_2048",
]

QUEUE_TESTS = [
    "queue_held_bursts",
    "queue_newest_cut",
]


def run(build, module, testcase):
    small = build == "small"
    run_cocotb(
        area=f"fft/sched_{build}",
        toplevel="tb_hm_fft_sched",
        sources=SOURCES,
        test_module=module,
        parameters={"Small": int(small)},
        testcase=testcase,
        seed=3,
        extra_env={"HM_SMALL": "1" if small else "0"},
    )


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", SHIFT_TESTS)
def test_sched_shift(build, testcase):
    run(build, "sched_shift_tb", testcase)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", REPLAY_TESTS)
def test_sched_replay(build, testcase):
    run(build, "sched_replay_tb", testcase)


@pytest.mark.parametrize("build", ["large", "small"])
@pytest.mark.parametrize("testcase", QUEUE_TESTS)
def test_sched_queue(build, testcase):
    run(build, "sched_queue_tb", testcase)
