"""Channel estimator tests in both builds."""

import pytest

from hm_runner import RTL, ROOT, read_filelist, run_cocotb

SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    *read_filelist("chest/chest.f"),
    ROOT / "dv" / "tests" / "unit" / "chest" / "hm_chest_tb_wrap.sv",
]


@pytest.mark.parametrize("build", ["large", "small"])
def test_chest(build):
    print(f"hm_chest, {build} build", flush=True)
    run_cocotb(
        area=f"chest/chest_{build}",
        toplevel="hm_chest_tb_wrap",
        sources=SOURCES,
        test_module="chest_tb",
        parameters={"SmallBuild": int(build == "small")},
        extra_env={"HM_CHEST_ANTENNAS": "2" if build == "small" else "4"},
    )


@pytest.mark.parametrize("antennas", [4, 2])
def test_coherence_margins(antennas):
    """The reference rule never fails a good burst and always fails a fold at CP = N/16."""
    import numpy as np

    import chest_ref
    import chest_stimulus

    rng = np.random.default_rng(500 + antennas)
    fft_size, cp, half, bursts = 128, 8, 55, 100
    use = (1 << antennas) - 1
    for fold in (0, 1, -1):
        worst = None
        for _ in range(bursts):
            residual = 0.02 * rng.choice([-1, 1]) + 0.013 * rng.standard_normal()
            ces1, ces2 = chest_stimulus.four_tap_ces(rng, fft_size, cp, half, antennas, 10.0,
                                                     residual, fold=fold)
            expect = chest_ref.estimate(ces1, ces2, [2] * antennas, [2] * antennas, use, use,
                                        fft_size, half, 3)
            _, bound = chest_stimulus.coherence_ratio(expect)
            worst = bound if worst is None else (max(worst, bound) if fold else min(worst, bound))
            assert expect["check_fail"] == (fold != 0), f"fold {fold}: bound {bound:.3f}"
        print(f"{antennas} antennas, fold {fold:+d}: {bursts} bursts, worst bound {worst:.3f}",
              flush=True)
