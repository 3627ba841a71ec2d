"""Burst onsets in narrow bands and right after the previous burst, on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_onset(name, build, **env):
    """Build one build into the shared top-level area and run burst_onset on it."""
    area = "large" if build == 0 else "small"
    run_cocotb(
        area=f"top/{area}",
        toplevel="hm_tb_top",
        sources=top_sources(build),
        test_module="burst_onset_tests",
        parameters={"Build": build},
        testcase="burst_onset",
        extra_env={"HM_BUILD": str(build), **{key: str(value) for key, value in env.items()}},
        test_dir=BUILD / "top" / f"run_onset_{name}",
    )


full = pytest.mark.full

# Narrow bands at four antennas and R = 4, S = 2, bursts one symbol period apart
NARROW = dict(HM_PILOTS="-32,31", HM_SYMBOLS=2, HM_GAPS="symbol", HM_BURSTS=3)

# One antenna, S = 1, bursts 0 to 64 vectors after the end of the one before
FOLLOWING = dict(HM_ANT_MASK="0x1", HM_SYMBOLS=1, HM_GAPS="0,64", HM_BURSTS=3)

# Case, build and settings, each seed chosen so that the older peak rule misplaces a burst, the 16-vector
# hold by default and the gated rule with HM_RULE=gated
CASES = [
    pytest.param("a_n2048_h32", 0, dict(NARROW, HM_FFT_LOG2=11, HM_CP=256, HM_HALF=32, HM_SEED=1),
                 id="a_n2048_h32"),
    pytest.param("b_n512_h50_small", 1, dict(FOLLOWING, HM_FFT_LOG2=9, HM_CP=64, HM_HALF=50,
                                             HM_PILOTS="-50,-18,17,49", HM_SEED=16),
                 id="b_n512_h50_small"),
    pytest.param("b_n2048_h200", 0, dict(FOLLOWING, HM_FFT_LOG2=11, HM_CP=256, HM_HALF=200,
                                         HM_PILOTS="-200,-70,69,199", HM_SEED=4),
                 id="b_n2048_h200", marks=full),
    pytest.param("b_n1024_cp183", 0, dict(FOLLOWING, HM_FFT_LOG2=10, HM_CP=183, HM_PERIOD=5, HM_HALF=123,
                                          HM_PILOTS="-123,-75,-27,26,74,122", HM_WINDOW=8, HM_GAPS="0,0",
                                          HM_SEED=1),
                 id="b_n1024_cp183", marks=full),
    pytest.param("a_n1024_h32", 0, dict(NARROW, HM_FFT_LOG2=10, HM_CP=128, HM_HALF=32, HM_SEED=1),
                 id="a_n1024_h32", marks=full),
    pytest.param("a_n2048_h44", 0, dict(NARROW, HM_FFT_LOG2=11, HM_CP=256, HM_HALF=44, HM_PILOTS="-44,43",
                                        HM_SEED=1),
                 id="a_n2048_h44", marks=full),
    pytest.param("a_n2048_h36", 0, dict(NARROW, HM_FFT_LOG2=11, HM_CP=256, HM_HALF=36, HM_PILOTS="-36,35",
                                        HM_SEED=6),
                 id="a_n2048_h36", marks=full),
    pytest.param("w_n2048_h895_w8", 0, dict(NARROW, HM_FFT_LOG2=11, HM_CP=256, HM_HALF=895,
                                            HM_PILOTS="-895,-298,298,894", HM_SYMBOLS=1, HM_WINDOW=8, HM_RULE="gated",
                                            HM_SEED=2),
                 id="w_n2048_h895_w8", marks=full),
    pytest.param("a_n2048_h53_cp512", 0, dict(NARROW, HM_FFT_LOG2=11, HM_CP=512, HM_HALF=53, HM_PILOTS="-53,52",
                                              HM_SYMBOLS=1, HM_BURSTS=2, HM_SNR=30, HM_RULE="gated", HM_SEED=1),
                 id="a_n2048_h53_cp512"),
    pytest.param("b_n1024_cp183_trains", 0, dict(FOLLOWING, HM_FFT_LOG2=10, HM_CP=183, HM_PERIOD=5, HM_HALF=123,
                                                 HM_PILOTS="-123,-75,-27,26,74,122", HM_WINDOW=8, HM_GAPS="0,0",
                                                 HM_BURSTS=14, HM_RULE="gated", HM_SEED="4,5"),
                 id="b_n1024_cp183_trains", marks=full),
]


@pytest.mark.parametrize("name,build,env", CASES)
def test_burst_onset(name, build, env):
    run_onset(name, build, **env)
