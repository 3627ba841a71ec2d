"""CES bins of a burst in the four-tap channel, with an optional folded fine estimate."""

import math

import numpy as np

import chest_ref
from hm_model.channel import TAP_DELAYS, tap_gains

BIN_MAX = (1 << 17) - 1


def clip_bin(value):
    return (int(max(-BIN_MAX, min(BIN_MAX, round(value.real)))),
            int(max(-BIN_MAX, min(BIN_MAX, round(value.imag)))))


def four_tap_ces(rng, fft_size, cp, half, antennas, snr_db, residual, fold=0, amplitude=30000.0,
                 gains=None):
    """CES1 and CES2 bins of every antenna.

    A fold of f subcarriers moves the content of subcarrier k into bin k + f,
    and CES2 turns against CES1 by 2 pi (f + residual) (N + CP) / N. Each
    antenna gets its own Rayleigh draw of the four taps and the noise is
    complex Gaussian at snr_db below the mean bin power.
    """
    gains = [1.0] * antennas if gains is None else gains
    sigma = amplitude / math.sqrt(2 * 10 ** (snr_db / 10))
    rotation = np.exp(2j * np.pi * (fold + residual) * (fft_size + cp) / fft_size)
    timing = rng.integers(0, 3)
    ces1 = {}
    ces2 = {}
    for a in range(antennas):
        taps = tap_gains(rng)
        for b in range(fft_size):
            k = b - fft_size if b >= fft_size // 2 else b
            source = k - fold
            if chest_ref.occupied(source, half):
                channel = np.sum(taps * np.exp(-2j * np.pi * (np.array(TAP_DELAYS) - timing)
                                               * source / fft_size))
                clean = gains[a] * amplitude * chest_ref.ces_value(source, half) * channel
            else:
                clean = 0.0
            noise1 = sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            noise2 = sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            ces1[(a, b)] = clip_bin(clean + noise1)
            ces2[(a, b)] = clip_bin(clean * rotation + noise2)
    return ces1, ces2


def coherence_ratio(expect):
    """|C| / E of a reference result, and the check's bound (4 max + 2 min) / (4 E)."""
    corr_re, corr_im, energy = expect["coherence"]
    if energy == 0:
        return 0.0, 0.0
    big = max(abs(corr_re), abs(corr_im))
    small = min(abs(corr_re), abs(corr_im))
    return math.hypot(corr_re, corr_im) / energy, (4 * big + 2 * small) / (4 * energy)


def sign_pattern_ces(fft_size, half, antennas, flips, turn=0.0, amplitude=20000.0):
    """Noiseless CES bins whose estimate changes sign across `flips` of the counted pairs.

    Bin k carries amplitude s(k) e^(j turn k), so C has the angle -turn and
    |C| / E is 1 - 2 flips / pairs. Returns the bins and the number of pairs.
    """
    order = [k for k in range(-half, half + 1) if k != 0]
    pairs = [i for i in range(len(order) - 1) if order[i] != -1]
    chosen = set(pairs[int(j * len(pairs) / flips)] for j in range(flips)) if flips else set()
    sign = 1
    values = {}
    for i, k in enumerate(order):
        values[k] = sign * amplitude * np.exp(1j * turn * k)
        if i in chosen:
            sign = -sign
    ces = {}
    for a in range(antennas):
        for b in range(fft_size):
            k = b - fft_size if b >= fft_size // 2 else b
            if k in values:
                ces[(a, b)] = clip_bin(chest_ref.ces_value(k, half) * values[k])
            else:
                ces[(a, b)] = (0, 0)
    return ces, len(pairs)
