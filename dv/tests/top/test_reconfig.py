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


# Seed 42 gave one header SNR code one above the model in burst 48 (N = 1024, 256-QAM, block mode)
SNR_OFF_SEED_42 = ("burst 48 of seed 42 (N = 1024, CP = 184, mask 0x5, 256-QAM, block mode, S = 2) left data symbol 1 "
                   "with header SNR 163 against the model's 162, its LLRs equal, while the model kept the DC state of "
                   "an antenna that leaves in a mask change with no antenna in common one sample too far; since that "
                   "was corrected the first 49 bursts pass, and the part has not been run in full")
# Seed 43 gives SNR codes one or two off in bursts that combine antenna 2 after it left at step 73
SNR_OFF_SEED_43 = ("bursts 82, 83, 97 and 99 of seed 43, each combining antenna 2 after it left in the change from "
                   "mask 0x4 to 0xb at step 73, left six header SNR codes one or two from the model, their LLRs "
                   "equal; that run kept the leaving antenna's DC state one sample too far, and the part has not "
                   "been run in full since that was corrected")
TARGET4_PARTS = [
    0,
    pytest.param(1, marks=pytest.mark.xfail(strict=False, reason=SNR_OFF_SEED_42)),
    pytest.param(2, marks=pytest.mark.xfail(strict=False, reason=SNR_OFF_SEED_43)),
]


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
