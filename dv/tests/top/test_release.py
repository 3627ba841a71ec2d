"""Release checks of hm_top on Verilator."""

import os

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

FULL = os.environ.get("HM_FULL") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full count, runs in make test-full")


def run_release(testcase, name=None, **env):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="release_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0", **{key: str(value) for key, value in env.items()}},
        test_dir=BUILD / "top" / f"run_release_{name or testcase}",
    )


def test_mask_activation():
    run_release("mask_activation")


def test_raised_threshold_latency():
    run_release("raised_threshold_latency")


@full_only
def test_fullcount_raised_threshold_latency():
    run_release("raised_threshold_latency", "raised_threshold_latency_30", HM_RAISED_BURSTS=30)


def test_replay_timeout_beside_live():
    run_release("replay_timeout_beside_live")


@full_only
def test_fullcount_replay_beside_live_no_timeout():
    run_release("replay_timeout_beside_live", "replay_beside_live_no_timeout", HM_REPLAY_TIMEOUT=0, HM_LIVE_SYMBOLS=24)


def test_rst_n_during_replay_then_traffic():
    run_release("rst_n_during_replay_then_traffic", HM_MONITORS=0)


def test_rst_n_during_preemption_then_traffic():
    run_release("rst_n_during_preemption_then_traffic")
