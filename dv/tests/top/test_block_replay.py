"""Block processing and replay tests of hm_top on Verilator."""

import os

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

FULL = os.environ.get("HM_FULL") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full count, runs in make test-full")


def run_replay(testcase, name=None, build=0, **env):
    """Run one test of replay_tests on one build, in the build area of the other top-level tests."""
    extra = {"HM_BUILD": str(build), **{key: str(value) for key, value in env.items()}}
    if FULL:
        extra["HM_FULL"] = "1"
    run_cocotb(
        area=f"top/{'large' if build == 0 else 'small'}",
        toplevel="hm_tb_top",
        sources=top_sources(build),
        test_module="replay_tests",
        parameters={"Build": build},
        testcase=testcase,
        extra_env=extra,
        test_dir=BUILD / "top" / f"run_replay_{name or testcase}",
    )


def test_store_exact_fill():
    run_replay("store_exact_fill")


def test_store_one_over():
    run_replay("store_one_over")


def test_small_store_exact_fill():
    run_replay("store_exact_fill", "small_store_exact_fill", build=1)


def test_small_store_one_over():
    run_replay("store_one_over", "small_store_one_over", build=1)


def test_r4_full_store_then_geometry():
    run_replay("r4_full_store_then_geometry")


def test_r5_replay_backpressure():
    run_replay("r5_replay_backpressure", HM_SYMBOLS=100)


@full_only
@pytest.mark.parametrize("pattern", ["random", "bursty", "none"])
def test_fullcount_r5_replay_backpressure(pattern):
    run_replay("r5_replay_backpressure", f"r5_{pattern}", HM_SYMBOLS=100, HM_BACKPRESSURE=pattern)


def test_s5_commit_under_block_traffic():
    run_replay("s5_commit_under_block_traffic", HM_BURSTS=6)


@full_only
def test_fullcount_s5_commit_under_block_traffic():
    run_replay("s5_commit_under_block_traffic", "s5_full", HM_BURSTS=16)


def test_live_burst_during_replay():
    run_replay("live_burst_during_replay")


def test_live_ahead_of_replay_128():
    run_replay("live_ahead_of_replay", "live_ahead_128", HM_LIVE_CASE="n128")


@full_only
def test_fullcount_live_ahead_of_replay_2048():
    run_replay("live_ahead_of_replay", "live_ahead_2048", HM_LIVE_CASE="n2048")


def test_preempted_block_burst():
    run_replay("preempted_block_burst")


def test_replay_timeout():
    run_replay("replay_timeout")


def test_rst_n_during_replay():
    run_replay("rst_n_during_replay", HM_MONITORS=0)


def test_presetn_during_replay():
    run_replay("presetn_during_replay")


@pytest.mark.parametrize("fft_log2", [7, pytest.param(8, marks=full_only)])
def test_target3_block(fft_log2):
    run_replay("target3_block", f"target3_block_{fft_log2}", HM_FFT_LOG2=fft_log2, HM_BURSTS=2 if FULL else 1)
