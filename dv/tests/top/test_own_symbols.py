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


def run_taps(name, build, lock, snr_db, pairs, seed, first=0, bursts=20):
    """Run bursts first to first + bursts - 1 of a four-tap train on one build."""
    number = BUILDS[build]
    run_cocotb(
        area=f"top/{build}",
        toplevel="hm_tb_top",
        sources=top_sources(number),
        test_module="own_symbols_tests",
        parameters={"Build": number},
        testcase="own_symbols_taps",
        seed=seed,
        extra_env={"HM_BUILD": str(number), "HM_SEED": str(seed), "HM_FIRST": str(first), "HM_BURSTS": str(bursts),
                   "HM_LOCK": hex(lock), "HM_SNR": str(snr_db), "HM_PAIRS": str(pairs)},
        test_dir=BUILD / "top" / f"run_own_symbols_taps_{name}",
    )


def taps_id(case):
    build, lock, snr_db, pairs, seed, first, bursts = case
    return f"{build}_{lock:04x}_{snr_db:.0f}db_p{pairs}_s{seed}_b{first}_{bursts}"


# Burst 0 of a four-tap train, whose own data symbol 0 locks 2,337 vectors after its start with 0.59 of its
# lock metric and preempts it with none valid
TAPS_SHORT = [
    ("small", 0x2000, 15.0, 4, 4, 0, 1),
]


@pytest.mark.parametrize("build,lock,snr_db,pairs,seed,first,bursts", TAPS_SHORT, ids=[taps_id(c) for c in TAPS_SHORT])
def test_own_symbols_taps_short(build, lock, snr_db, pairs, seed, first, bursts):
    run_taps(taps_id((build, lock, snr_db, pairs, seed, first, bursts)), build, lock, snr_db, pairs, seed, first, bursts)


# Whole four-tap trains of 20 bursts, one seed for each lock threshold, SNR and pilot count, each with at
# least one burst whose own lock passed the guard, with the seed of the short case among them
TAPS_TRAINS = [
    ("small", 0x2000, 15.0, 2, 12, 0, 20),
    ("small", 0x2000, 15.0, 4, 4, 0, 20),
    ("small", 0x2000, 20.0, 2, 3, 0, 20),
    ("small", 0x2000, 20.0, 4, 23, 0, 20),
    ("small", 0x1000, 15.0, 2, 13, 0, 20),
    ("small", 0x1000, 15.0, 4, 5, 0, 20),
    ("small", 0x1000, 20.0, 2, 20, 0, 20),
    ("small", 0x1000, 20.0, 4, 27, 0, 20),
]

# Burst 12 of a four-tap train on four antennas, whose own data symbol 1 locks 3,077 vectors after its start
# with 0.62 of its lock metric
TAPS_LARGE = [
    ("large", 0x2000, 20.0, 4, 6, 12, 1),
]


@pytest.mark.full
@pytest.mark.parametrize("build,lock,snr_db,pairs,seed,first,bursts", TAPS_TRAINS, ids=[taps_id(c) for c in TAPS_TRAINS])
def test_own_symbols_taps_train(build, lock, snr_db, pairs, seed, first, bursts):
    run_taps(taps_id((build, lock, snr_db, pairs, seed, first, bursts)), build, lock, snr_db, pairs, seed, first, bursts)


@pytest.mark.full
@pytest.mark.parametrize("build,lock,snr_db,pairs,seed,first,bursts", TAPS_LARGE, ids=[taps_id(c) for c in TAPS_LARGE])
def test_own_symbols_taps_large(build, lock, snr_db, pairs, seed, first, bursts):
    run_taps(taps_id((build, lock, snr_db, pairs, seed, first, bursts)), build, lock, snr_db, pairs, seed, first, bursts)
