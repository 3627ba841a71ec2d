"""Plateau rule against the detector model."""

import numpy as np
import pytest

import ctrl_model as model
from hm_model import airif, channel, detect, stimulus

# Acquisition margin A_max - A at W = 16, CP = N/16 and R = 4
MARGIN_CLOCKS = {128: 39, 512: 169}
PERIOD = 4

# Latest candidate vector after the apex that the budget's 98 to 102 clocks allow
BUDGET_VECTORS = 17
BURSTS = 30


def burst_config(size):
    half = 7 * size // 16 - 4
    return airif.make_config(
        fft_log2=size.bit_length() - 1,
        cp_len=size // 16,
        occ_half=half,
        pilot_bin=[-half, -size // 8, size // 8, half - 1],
        num_symbols=2,
    )


def candidate_time(corr, size, threshold, plateau, apex):
    """Vector that raises the burst's candidate in the detector model, None if none does."""
    count = len(corr.m16)
    candidates, _ = detect.plateau(
        corr, np.full(count, size), np.full(count, threshold), np.full(count, plateau)
    )
    times = [c.time for c in candidates if apex <= c.time < apex + 2 * size]
    return times[0] if times else None


def candidate_delays(size, threshold, plateau):
    """Vectors by which bursts at 10 dB raise their candidates later than the budget allows, and the worst in clocks.

    A burst whose plateau ends shorter than 4 det_plateau vectors is a false alarm and is left out.
    """
    cfg = burst_config(size)
    rng = np.random.default_rng(size + threshold + plateau)
    delays = []
    for number in range(BURSTS):
        offset = rng.uniform(-size / 4, size / 4)
        scenario = channel.Scenario(epsilon=offset, snr_db=model.PLATEAU_SNR_DB)
        stream = stimulus.burst_stream([cfg], [scenario], 4, rng, gap=3 * size, tail=3 * size)
        apex = stream.bursts[0].start + 2 * size - 1
        corr = detect.correlate([np.asarray(v) for v in stream.re], [np.asarray(v) for v in stream.im], size)
        late = candidate_time(corr, size, threshold, plateau, apex)
        delays.append(None if late is None else max(0, late - (apex + BUDGET_VECTORS)))
    found = [d for d in delays if d is not None]
    worst = max(found, default=0) * PERIOD
    print(f"N={size} threshold 0x{threshold:04X} det_plateau {plateau}: {len(delays) - len(found)} false alarms, "
          f"worst delay {worst} clocks against a margin of {MARGIN_CLOCKS[size]}", flush=True)
    return found, worst


@pytest.mark.parametrize(
    "size, threshold",
    [(128, 0x4FFF), (128, 0x8FFF), (512, 0x4FFF), (512, 0x8FFF)],
)
def test_plateau_limit_keeps_budget(size, threshold):
    """At 10 dB, the largest legal det_plateau delays no candidate beyond the acquisition margin."""
    plateau = min(model.plateau_limit(size, threshold), 255)
    found, worst = candidate_delays(size, threshold, plateau)
    assert found, "every burst is a false alarm"
    assert worst <= MARGIN_CLOCKS[size]


def test_threshold_blind_limit_fails():
    """The former limit of 25 at N = 128 and threshold 0x8000 is now rejected, and its bursts are late or lost."""
    assert model.validate(model.Config(det_threshold=0x8000, det_plateau=25), model.LARGE) == model.PLATEAU
    found, worst = candidate_delays(128, 0x8000, 25)
    assert len(found) < BURSTS or worst > MARGIN_CLOCKS[128]
