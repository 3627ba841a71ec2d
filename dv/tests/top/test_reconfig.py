"""Reconfiguration, antenna-drop, timeout and statistics tests of hm_top on Verilator."""

import os

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_reconfig(testcase, seed=1, extra_env=None):
    # Give every parameter set its own run folder, because workers run them side by side
    suffix = "".join(f"_{value}" for value in (extra_env or {}).values())
    env = {"HM_BUILD": "0"}
    if os.environ.get("HM_FULL"):
        env["HM_FULL"] = os.environ["HM_FULL"]
    env.update(extra_env or {})
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="reconfig_tests",
        parameters={"Build": 0},
        testcase=testcase,
        seed=seed,
        extra_env=env,
        test_dir=BUILD / "top" / f"run_{testcase}_{seed}{suffix}",
    )


# Three parts of 100 bursts, on seeds 41, 42 and 43
TARGET4_PARTS = [0, 1, 2]


@pytest.mark.parametrize("part", TARGET4_PARTS if os.environ.get("HM_FULL") == "1" else [0])
def test_target4_reconfiguration(part):
    run_reconfig("target4_reconfiguration", seed=1 + part, extra_env={"HM_TARGET4_PART": str(part)})


@pytest.mark.parametrize(
    "case",
    [
        "n128_after_s16",
        "n128_after_s1",
        "n128_cp32_after_s16",
        "n512_after_s16",
    ],
)
def test_r2_minimum_gap(case):
    run_reconfig("r2_minimum_gap", extra_env={"HM_R2_CASE": case})


# Gaps in clocks: long, the detector's window valid again (2N + 2 vectors), shorter, none
@pytest.mark.parametrize(
    "case, gap",
    [
        ("n128_after_s16", 2224),
        ("n128_after_s16", 1032),
        ("n128_after_s16", 1000),
        ("n128_after_s16", 0),
        ("n512_after_s16", 0),
    ],
)
def test_r2_short_gap(case, gap):
    run_reconfig("r2_short_gap", extra_env={"HM_R2_CASE": case, "HM_R2_GAP": str(gap)})


def test_r3_preempt_after_boundary():
    run_reconfig("r3_preempt_after_boundary")


@pytest.mark.parametrize("antenna", [0, 1, 2, 3])
def test_antenna_drop(antenna):
    run_reconfig("antenna_drop", extra_env={"HM_DROP_ANTENNAS": str(antenna)})


def test_timeouts():
    run_reconfig("timeouts")


def test_interrupt_causes():
    run_reconfig("interrupt_causes")


def test_corner_cases():
    run_reconfig("corner_cases")


def test_agc_loop():
    run_reconfig("agc_loop")


@pytest.mark.parametrize("number", [0, 1, 2])
def test_partial_mask_bit_exact(number):
    run_reconfig("partial_mask_bit_exact", extra_env={"HM_MASK_SET": str(number)})
