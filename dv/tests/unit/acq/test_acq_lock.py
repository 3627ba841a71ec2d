"""Lock rate of the acquisition model in the four-tap channel."""

import os

import numpy as np
import pytest
from hm_model import acq, airif, channel, stimulus

FULL = os.environ.get("HM_FULL") == "1"
SNR_DB = 30.0
WINDOW = 16
ANTENNAS = 4
LEAD = 300
DISPERSIVE_LOCK = 0x2000
RESET_LOCK = 0x4000
MISSING_LIMIT = 0.01


class TrainingBurst:
    """The two training copies and one symbol of silence, as channel.receive takes them."""

    def __init__(self, cfg):
        block = airif.training_block(cfg)
        self.fft_size = airif.fft_size(cfg)
        self.samples = np.concatenate([block, block, np.zeros(self.fft_size)])


def peak_metrics(n, count, seed):
    """Peak metric and start error of `count` bursts with offsets over the guaranteed range."""
    rng = np.random.default_rng(seed)
    n_fft = 1 << n
    cfg = airif.make_config(fft_log2=n, cp_len=n_fft // 16, occ_half=int(0.4 * n_fft))
    burst = TrainingBurst(cfg)
    metrics = np.zeros(count, dtype=np.int64)
    lateness = np.zeros(count, dtype=np.int64)
    for b in range(count):
        scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=SNR_DB, multipath=True)
        rx = channel.receive(burst, scenario, ANTENNAS, rng, lead=LEAD, tail=64)
        codes = [channel.adc(x) for x in rx]
        v_re = np.array([acq.capture(re) for re, _ in codes])
        v_im = np.array([acq.capture(im) for _, im in codes])
        result = acq.acquire(v_re, v_im, LEAD, n, WINDOW, DISPERSIVE_LOCK)
        metrics[b] = result.peak_metric
        lateness[b] = result.start - LEAD
        if (b + 1) % 100 == 0:
            print(f"N = {n_fft}: {b + 1} of {count} bursts", flush=True)
    return metrics, lateness


@pytest.mark.parametrize("n", [7, 8] + ([pytest.param(9, marks=pytest.mark.full)] if FULL else []))
def test_lock_four_tap(n):
    count = 1000 if FULL else 200
    metrics, lateness = peak_metrics(n, count, 1000 + n)
    missing = int(np.sum(metrics < DISPERSIVE_LOCK))
    missing_reset = int(np.sum(metrics < RESET_LOCK))
    print(
        f"N = {1 << n}, four-tap channel, {SNR_DB:.0f} dB: {missing} of {count} bursts miss lock at "
        f"ACQ_LOCK = 0x{DISPERSIVE_LOCK:04X}, {missing_reset} at 0x{RESET_LOCK:04X}, "
        f"lowest peak {metrics.min()}, {int(np.sum(lateness != 0))} starts off the burst start "
        f"(from {lateness.min()} to {lateness.max()} samples)",
        flush=True,
    )
    assert missing <= MISSING_LIMIT * count, f"{missing} of {count} bursts miss lock"
