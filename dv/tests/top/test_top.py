"""Top-level tests of hm_top on Verilator, one simulation per cocotb test."""

import os

import pytest

from hm_runner import BUILD, ROOT, RTL, read_filelist, run_cocotb

TB = ROOT / "dv" / "tb"
FILELISTS = {0: "hm_large.f", 1: "hm_small.f"}


def top_sources(build):
    """RTL of one build plus the testbench wrapper."""
    filelist = RTL / FILELISTS[build]
    if not filelist.exists():
        raise FileNotFoundError(f"rtl/{FILELISTS[build]} is not in the tree, so hm_top cannot be built")
    return [*read_filelist(FILELISTS[build]), TB / "hm_tb_top.sv"]


def run_top(testcase, build=0, seed=1, extra_env=None, suffix=""):
    """Build the wrapper for one build and run one cocotb test on it."""
    env = {"HM_BUILD": str(build)}
    if os.environ.get("HM_FULL"):
        env["HM_FULL"] = os.environ["HM_FULL"]
    env.update(extra_env or {})
    run_cocotb(
        area=f"top/{'large' if build == 0 else 'small'}",
        toplevel="hm_tb_top",
        sources=top_sources(build),
        test_module="top_tests",
        parameters={"Build": build},
        testcase=testcase,
        seed=seed,
        extra_env=env,
        test_dir=BUILD / "top" / f"run_{testcase}_{seed}{suffix}",
    )


def test_smoke_burst():
    run_top("smoke_burst")


def test_random_bursts_all_modulations():
    run_top("random_bursts_all_modulations")


def test_back_to_back():
    run_top("back_to_back")


def test_output_backpressure():
    run_top("output_backpressure")


def test_rst_n_mid_traffic():
    run_top("rst_n_mid_traffic")


def test_presetn_mid_traffic():
    run_top("presetn_mid_traffic")


@pytest.mark.parametrize("seed", [11, 12, 13])
def test_random_initial_state(seed):
    run_top("smoke_burst", seed=seed)


def test_register_access():
    run_top("register_access")


def test_register_rules():
    run_top("register_rules")


def test_interrupt_and_w1c():
    run_top("interrupt_and_w1c")


def test_commit_validation():
    run_top("commit_validation")


def test_commit_one_cycle_before_burst():
    run_top("commit_one_cycle_before_burst")


def test_clipping_one_antenna():
    run_top("clipping_one_antenna")


def test_stalled_antenna():
    run_top("stalled_antenna")


@pytest.mark.parametrize("case", ["32", "16", "16-n128", "21-half", "21-end", "21-miss", "repeat"])
def test_training_cut_by_new_burst(case):
    run_top("training_cut_by_new_burst", extra_env={"HM_CUT_CASE": case}, suffix=f"_{case}")


def test_target1_acquisition():
    run_top("target1_acquisition")


def test_target2_fine_offset():
    run_top("target2_fine_offset")


def test_corner_offsets():
    run_top("corner_offsets")


def test_small_build_smoke():
    run_top("smoke_burst", build=1)
