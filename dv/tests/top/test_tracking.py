"""FFT sizes, full-load latency and pilot tracking of hm_top on Verilator."""

import os

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

FULL = os.environ.get("HM_FULL") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full count, runs in make test-full")

# FFT sizes and prefixes (N/16 and N/4) of each build
LARGE_SIZES = [(log2, cp) for log2 in range(7, 12) for cp in ((1 << log2) // 16, (1 << log2) // 4)]
SMALL_SIZES = [(log2, cp) for log2 in range(7, 10) for cp in ((1 << log2) // 16, (1 << log2) // 4)]
ALL_SIZES = [(0, *s) for s in LARGE_SIZES] + [(1, *s) for s in SMALL_SIZES]
FAST_SIZES = [(0, 7, 32)]


def size_id(build, fft_log2, cp):
    return f"{'large' if build == 0 else 'small'}-N{1 << fft_log2}-CP{cp}"


def run_tracking(testcase, build=0, name=None, **env):
    """Build one build into the shared top-level area and run one test of tracking_tests on it."""
    extra = {"HM_BUILD": str(build), **{key: str(value) for key, value in env.items()}}
    if FULL:
        extra["HM_FULL"] = "1"
    run_cocotb(
        area=f"top/{'large' if build == 0 else 'small'}",
        toplevel="hm_tb_top",
        sources=top_sources(build),
        test_module="tracking_tests",
        parameters={"Build": build},
        testcase=testcase,
        extra_env=extra,
        test_dir=BUILD / "top" / f"run_track_{name or testcase}",
    )


@pytest.mark.parametrize("build,fft_log2,cp", FAST_SIZES, ids=[size_id(*s) for s in FAST_SIZES])
def test_fft_size(build, fft_log2, cp):
    run_tracking("fft_size", build, f"fft_{build}_{fft_log2}_{cp}", HM_FFT_LOG2=fft_log2, HM_CP=cp)


@full_only
@pytest.mark.parametrize("build,fft_log2,cp", ALL_SIZES, ids=[size_id(*s) for s in ALL_SIZES])
def test_fullcount_fft_size(build, fft_log2, cp):
    run_tracking("fft_size", build, f"fft_full_{build}_{fft_log2}_{cp}", HM_FFT_LOG2=fft_log2, HM_CP=cp, HM_SYMBOLS=6)


@full_only
def test_fullcount_latency_2048():
    run_tracking("full_load_latency_2048", 0, "latency_2048", HM_SYMBOLS=30)


@full_only
def test_fullcount_latency_2048_short():
    run_tracking("full_load_latency_2048", 0, "latency_2048_short", HM_SYMBOLS=6)


@pytest.mark.parametrize("fft_log2", [7, 9, 11])
def test_target3_evm(fft_log2):
    if fft_log2 != 9 and not FULL:
        pytest.skip("N = 128 and 2048 run in make test-full")
    run_tracking("target3_evm", 0, f"target3_{fft_log2}", HM_FFT_LOG2=fft_log2, HM_BURSTS=2 if FULL else 1)

