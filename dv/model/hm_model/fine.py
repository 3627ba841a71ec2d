"""Bit-exact model of the hm_fine estimator."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

CORDIC_WIDTH = 27
CORDIC_STAGES = 16
ANGLE_SHIFT = 8
WEIGHT_SHIFT = 8
RESULT_SHIFT = 8
WORD_MASK = (1 << 32) - 1
K_FINE = 127


@dataclass
class Estimate:
    in_range: bool
    freq: int
    residual: int
    num: int = 0
    den: int = 0


def signed32(value):
    value &= WORD_MASK
    return value - (1 << 32) if value >> 31 else value


def estimate(r_re, r_im, l_re, l_im, coarse_offset, n):
    """Estimate from the pairs (antennas x lags) of the valid antennas and the coarse grid index m."""
    r_re, r_im, l_re, l_im = (np.asarray(v, dtype=np.int64) for v in (r_re, r_im, l_re, l_im))
    half = r_re.shape[1]
    lag = np.arange(half, dtype=np.int64)
    distance = 2 * lag + 1

    # Combine the pair products over the antennas
    z_re = np.sum(r_re * l_re + r_im * l_im, axis=0)
    z_im = np.sum(r_im * l_re - r_re * l_im, axis=0)

    # Angle and magnitude of every lag
    gain, _, theta = common.cordic(z_re, z_im, np.zeros(half, dtype=np.int64), CORDIC_WIDTH, CORDIC_STAGES, vectoring=True)

    # Remove the coarse phase
    kappa = (coarse_offset * distance * (1 << (31 - n))) & WORD_MASK
    phi = common.wrap(theta - kappa, 32)
    f = phi >> ANGLE_SHIFT
    w = gain >> WEIGHT_SHIFT

    # Weighted slope through the origin
    u = [int(a) * int(b) for a, b in zip(w, distance)]
    num = sum(ui * int(fi) for ui, fi in zip(u, f))
    den = sum(ui * int(di) for ui, di in zip(u, distance))
    if den:
        r = common.divide(num << RESULT_SHIFT, den)
        r = max(min(r, (1 << 31) - 1), -(1 << 31))
    else:
        r = 0
    freq = signed32(coarse_offset * (1 << (31 - n)) + r)
    in_range = den != 0 and abs(r) <= (1 << (31 - n))
    return Estimate(in_range, freq, r, num, den)
