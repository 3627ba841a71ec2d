"""Latency measurements of hm_top at full load on Verilator."""

import os

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

FULL = os.environ.get("HM_FULL") == "1"
full_only = pytest.mark.skipif(not FULL, reason="full count, runs in make test-full")


def run_latency(testcase, name, **env):
    extra = {"HM_BUILD": "0", **{key: str(value) for key, value in env.items()}}
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="latency_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env=extra,
        test_dir=BUILD / "top" / f"run_{name}",
    )


def test_full_load_latency():
    run_latency("full_load_latency", "full_load_latency")


def test_smallest_prefix_latency_128():
    run_latency("smallest_prefix_latency", "smallest_prefix_latency_7", HM_FFT_LOG2=7, HM_LATENCY_SYMBOLS=8)


@full_only
@pytest.mark.parametrize(
    "fft_log2",
    [7, 8, 9, 10, 11],
)
def test_fullcount_smallest_prefix_latency(fft_log2):
    run_latency("smallest_prefix_latency", f"fullcount_smallest_prefix_latency_{fft_log2}", HM_FFT_LOG2=fft_log2,
                HM_LATENCY_SYMBOLS=24)
