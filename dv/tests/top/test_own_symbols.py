"""Narrow-band bursts at the dispersive-channel settings on hm_top, on Verilator."""

import pytest

from hm_runner import BUILD, run_cocotb
from test_top import top_sources

BUILDS = {"large": 0, "small": 1}


def run_own(name, build, seed, first=0, bursts=60):
    """Run bursts first to first + bursts - 1 of the train of `seed` on one build."""
    number = BUILDS[build]
    run_cocotb(
        area=f"top/{build}",
        toplevel="hm_tb_top",
        sources=top_sources(number),
        test_module="own_symbols_tests",
        parameters={"Build": number},
        testcase="own_symbols",
        seed=seed,
        extra_env={"HM_BUILD": str(number), "HM_SEED": str(seed), "HM_FIRST": str(first), "HM_BURSTS": str(bursts)},
        test_dir=BUILD / "top" / f"run_own_symbols_{name}",
    )


# Bursts of the trains whose own symbols locked: seed 7 burst 2 in data symbol 4, seed 4 burst 41 in
# CES2. On the small build the lock of seed 7 burst 2 comes after the burst's last record has left.
SHORT = [
    ("large", 7, 2, 1),
    ("small", 4, 41, 1),
    ("small", 7, 2, 1),
]


@pytest.mark.parametrize("build,seed,first,bursts", SHORT, ids=[f"{c[0]}_s{c[1]}_b{c[2]}_{c[3]}" for c in SHORT])
def test_own_symbols_short(build, seed, first, bursts):
    run_own(f"{build}_s{seed}_b{first}_{bursts}", build, seed, first, bursts)


# Whole trains of 60 bursts, with the seeds of both short cases among them
TRAINS = [
    ("large", 1),
    ("large", 3),
    ("large", 4),
    ("large", 7),
    ("small", 2),
    ("small", 3),
    ("small", 4),
    ("small", 7),
    ("small", 13),
]


@pytest.mark.full
@pytest.mark.parametrize("build,seed", TRAINS, ids=[f"{c[0]}_s{c[1]}" for c in TRAINS])
def test_own_symbols_train(build, seed):
    run_own(f"{build}_s{seed}", build, seed)
