"""Last-burst registers and coherence check of hm_top on Verilator, and the coherence rule of the model."""

import numpy as np
import pytest

from hm_model import airif, channel, chest
from hm_runner import BUILD, run_cocotb
from test_top import top_sources


def run_status(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="status_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_{testcase}",
    )


@pytest.mark.parametrize("c_re, c_im", [(1000, 0), (0, -1000), (-700, 300), (250, -250), (1, 0)])
def test_coherence_rule_boundary(c_re, c_im):
    large, small = max(abs(c_re), abs(c_im)), min(abs(c_re), abs(c_im))
    limit = 4 * large + 2 * small
    print(f"C = {c_re} + {c_im}j: passes up to E = {limit}")
    assert not chest.coherence_fails(c_re, c_im, limit)
    assert chest.coherence_fails(c_re, c_im, limit + 1)
    assert not chest.coherence_fails(c_re, c_im, 0)


def test_coherence_rule_ratio():
    rng = np.random.default_rng(5)
    angles = rng.uniform(0, 2 * np.pi, 2000)
    energy = 10**9
    for ratio, fails in ((0.2236, True), (0.25, False)):
        c = ratio * energy * np.exp(1j * angles)
        outcome = [chest.coherence_fails(int(round(v.real)), int(round(v.imag)), energy) for v in c]
        print(f"|C| / E = {ratio}: {sum(outcome)} of {len(c)} angles fail")
        assert all(o == fails for o in outcome)


def ces_frame(cfg, gains, fold, rotation, rng, snr_db=30.0):
    """One CES frame of every antenna, natural bin order, shifted by `fold` bins as a folded fine estimate leaves it."""
    n_fft = airif.fft_size(cfg)
    bins = airif.occupied(cfg) % n_fft
    sent = np.zeros(n_fft, dtype=complex)
    sent[bins] = airif.ces_values(cfg)
    sigma = 16000 / 10 ** (snr_db / 20)
    re = np.zeros((len(gains), n_fft), dtype=np.int64)
    im = np.zeros((len(gains), n_fft), dtype=np.int64)
    for a, gain in enumerate(gains):
        value = np.roll(16000 * gain * sent, fold) * np.exp(1j * rotation)
        value += sigma * (rng.standard_normal(n_fft) + 1j * rng.standard_normal(n_fft)) / np.sqrt(2)
        re[a], im[a] = np.round(value.real), np.round(value.imag)
    return re, im, [0] * len(gains), (1 << len(gains)) - 1


@pytest.mark.parametrize("multipath", [False, True])
def test_coherence_fold_in_model(multipath):
    """At N = 128 and CP = N/16 every good burst passes and every one folded by one subcarrier fails."""
    rng = np.random.default_rng(11 + multipath)
    cfg = airif.make_config(fft_log2=7, cp_len=8, occ_half=51, pilot_bin=[-40, -14, 13, 39], smooth_span=3)
    n_fft = airif.fft_size(cfg)
    ratios = {0: [], 1: [], -1: []}
    for _ in range(20):
        gains = []
        for _ in range(4):
            response = np.zeros(n_fft, dtype=complex)
            if multipath:
                response[list(channel.TAP_DELAYS)] = channel.tap_gains(rng)
            else:
                response[0] = np.exp(2j * np.pi * rng.uniform())
            gains.append(np.fft.fft(response) / 2)
        rotation = rng.uniform(-0.5, 0.5)
        for fold in ratios:
            bank = chest.estimate(ces_frame(cfg, gains, fold, 0.0, rng), ces_frame(cfg, gains, fold, rotation, rng), cfg, 4)
            c_re, c_im, energy = bank.coherence
            ratios[fold].append((abs(complex(c_re, c_im)) / energy, chest.coherence_fails(c_re, c_im, energy)))
    for fold, values in ratios.items():
        low, high = min(r for r, _ in values), max(r for r, _ in values)
        print(f"fold {fold:+d}: |C| / E from {low:.3f} to {high:.3f}, {sum(f for _, f in values)} of {len(values)} fail")
        assert all(f == (fold != 0) for _, f in values)


def test_lb_result_after_preemption():
    run_status("lb_result_after_preemption")


def test_coherence_check():
    run_status("coherence_check")
