"""Bit-exact model of the hm_track common phase and SNR estimate."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

from . import airif

CORDIC_STAGES = 12
VECTOR_BITS = 18
PHASOR_BITS = 16
PHASOR_SEED = 9949

# An all-zero pilot sum bypasses the rotator, because (9949, 0) rotated by 0 gives (16384, -5)
UNIT_PHASOR = (16384, 0)
SNR_MAX = 255
SNR_SCALE = 771
LOG_STEPS = 64
LOG_TABLE = [round(64 * np.log2(1 + (j + 0.5) / 64)) for j in range(LOG_STEPS)]
POLARITY = airif.prbs(127)


@dataclass
class Correction:
    cpe_cos: int
    cpe_sin: int
    slope: int
    snr: int
    angle: int


def log2_code(x):
    """L(x) = 64 e + T(j), log2 of a positive integer in 1/64 units."""
    e = x.bit_length() - 1
    j = (x >> (e - 6)) & 63 if e >= 6 else (x << (6 - e)) & 63
    return 64 * e + LOG_TABLE[j]


def snr_code(delta_power, sum_power):
    numerator = delta_power - sum_power
    denominator = 2 * sum_power
    if numerator <= 0:
        return 0
    if denominator == 0:
        return SNR_MAX
    code = (SNR_SCALE * (log2_code(numerator) - log2_code(denominator)) + 2048) >> 12
    return min(max(code, 0), SNR_MAX)


def shift_into(value_re, value_im, bits):
    """Shift right (floor) by the least s that brings both parts into the signed range of `bits`."""
    low, high = -(1 << (bits - 1)), 1 << (bits - 1)
    shift = 0
    while not (low <= value_re >> shift < high and low <= value_im >> shift < high):
        shift += 1
    return value_re >> shift, value_im >> shift


def phasor(angle, stages, seed=PHASOR_SEED):
    """Rotation of (seed, 0) by `angle`, saturated to 16 bits."""
    x, y, _ = common.cordic(seed, 0, angle, PHASOR_BITS, stages, vectoring=False)
    return int(common.saturate(x, PHASOR_BITS)), int(common.saturate(y, PHASOR_BITS))


def correction(lower_re, lower_im, upper_re, upper_im, symbol):
    """Correction of data symbol `symbol` from its combined pilot pairs (Q3.12 values)."""
    lower = np.asarray(lower_re, dtype=np.int64), np.asarray(lower_im, dtype=np.int64)
    upper = np.asarray(upper_re, dtype=np.int64), np.asarray(upper_im, dtype=np.int64)
    d_re, d_im = lower[0] - upper[0], lower[1] - upper[1]
    s_re, s_im = lower[0] + upper[0], lower[1] + upper[1]
    polarity = 1 - 2 * int(POLARITY[symbol % 127])
    g_re, g_im = polarity * int(d_re.sum()), polarity * int(d_im.sum())

    # Common phase and the phasor that removes it
    if g_re == 0 and g_im == 0:
        angle = 0
        cpe_cos, cpe_sin = UNIT_PHASOR
    else:
        x, y = shift_into(g_re, g_im, VECTOR_BITS)
        angle = int(common.cordic(x, y, 0, VECTOR_BITS, CORDIC_STAGES, vectoring=True)[2])
        cpe_cos, cpe_sin = phasor((-angle) & 0xFFFFFFFF, CORDIC_STAGES)

    # SNR from the pilot differences and sums
    delta_power = int(np.sum(d_re * d_re + d_im * d_im))
    sum_power = int(np.sum(s_re * s_re + s_im * s_im))
    return Correction(cpe_cos, cpe_sin, 0, snr_code(delta_power, sum_power), angle)
