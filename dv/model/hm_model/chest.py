"""Bit-exact model of the hm_chest estimate and noise variance."""

import math
from dataclasses import dataclass

import numpy as np

import hm_common_model as common

from . import airif, track

STORE_BITS = 16
VECTOR_BITS = 18
DEROTATE_BITS = 17
CORDIC_STAGES = 16
PHASOR_BITS = 16
PHASOR_SHIFT = 14
VARIANCE_SHIFT = 28
SMOOTH_TABLE = {1: 32768, 2: 16384, 3: 10923, 4: 8192, 5: 6554, 6: 5461, 7: 4681}
MANTISSA_BITS = 11
RAMP_POINTS = 2048
RAMP_OCTANT = 256
RAMP_ONE = 1 << 14
SUM_BITS = 18
OCTANT_COS = [math.floor(RAMP_ONE * math.cos(2 * math.pi * i / RAMP_POINTS) + 0.5) for i in range(RAMP_OCTANT + 1)]
OCTANT_SIN = [math.floor(RAMP_ONE * math.sin(2 * math.pi * i / RAMP_POINTS) + 0.5) for i in range(RAMP_OCTANT + 1)]


@dataclass
class Estimate:
    """Bank contents for one burst, arrays antennas x occupied subcarriers (ascending k)."""

    h_re: np.ndarray
    h_im: np.ndarray
    exponent: np.ndarray
    noise_code: np.ndarray
    variance: np.ndarray
    active: list
    phasor: tuple
    angle: int
    coherence: tuple


def rsh(x, shift):
    x = np.asarray(x, dtype=np.int64)
    if shift <= 0:
        return x
    return (x + (1 << (shift - 1))) >> shift


def least_squares(re, im, cfg):
    """Stored values s of one antenna's CES frame from its bins in natural order."""
    n_fft = airif.fft_size(cfg)
    bins = airif.occupied(cfg) % n_fft
    known = airif.ces_values(cfg).astype(np.int64)
    s_re = common.saturate((known * np.asarray(re, dtype=np.int64)[bins] + 2) >> 2, STORE_BITS)
    s_im = common.saturate((known * np.asarray(im, dtype=np.int64)[bins] + 2) >> 2, STORE_BITS)
    return s_re, s_im


def noise_code(variance):
    """Small float of the noise variance, exponent in bits 15:11."""
    variance = int(variance)
    if variance < (1 << MANTISSA_BITS):
        return variance
    t = variance.bit_length() - MANTISSA_BITS
    if t > 31:
        return (31 << MANTISSA_BITS) | 2047
    return (t << MANTISSA_BITS) | (variance >> t)


def ramp_phasor(k, fft_log2, span):
    """P(k) = (p_c, p_s), the twiddle that stands for exp(+j 2 pi 4 k / N), (2^14, 0) at span 1."""
    m = (int(k) << (13 - fft_log2)) % RAMP_POINTS if span > 1 else 0
    j, quadrant = m % 512, m // 512
    c, s = (OCTANT_COS[j], OCTANT_SIN[j]) if j <= RAMP_OCTANT else (OCTANT_SIN[512 - j], OCTANT_COS[512 - j])
    return ((c, s), (-s, c), (-c, -s), (s, -c))[quadrant]


def ramp_phasors(cfg):
    """Ramp phasors of the occupied list as two arrays."""
    pairs = [ramp_phasor(k, cfg["fft_log2"], cfg["smooth_span"]) for k in airif.occupied(cfg)]
    return np.array([p[0] for p in pairs], dtype=np.int64), np.array([p[1] for p in pairs], dtype=np.int64)


def ramp_free_sum(a1, a2, rotation, ramp):
    """u' = P u with one rounding, CES2 derotated by q = r* P."""
    r_c, r_s = rotation
    p_c, p_s = ramp
    q_c = (r_c * p_c + r_s * p_s + (1 << 13)) >> 14
    q_s = (r_c * p_s - r_s * p_c + (1 << 13)) >> 14
    u_re = a1[0] * p_c - a1[1] * p_s + a2[0] * q_c - a2[1] * q_s
    u_im = a1[0] * p_s + a1[1] * p_c + a2[1] * q_c + a2[0] * q_s
    return common.saturate((u_re + (1 << 13)) >> 14, SUM_BITS), common.saturate((u_im + (1 << 13)) >> 14, SUM_BITS)


def smooth(u_re, u_im, span, ramp):
    """Smoothed estimate of one antenna from its ramp-free values u', band edges truncated, ramp restored."""
    u_re = np.asarray(u_re, dtype=np.int64)
    u_im = np.asarray(u_im, dtype=np.int64)
    count = len(u_re)
    half = (span - 1) // 2
    index = np.arange(count)
    low = np.maximum(index - half, 0)
    high = np.minimum(index + half, count - 1)
    total_re = np.cumsum(np.concatenate([[0], u_re]))
    total_im = np.cumsum(np.concatenate([[0], u_im]))
    s_re = total_re[high + 1] - total_re[low]
    s_im = total_im[high + 1] - total_im[low]
    factor = np.array([SMOOTH_TABLE[int(k)] for k in high - low + 1], dtype=np.int64)

    # Restore the ramp and divide by the window size in one coefficient
    q_c = (factor * ramp[0] + (1 << 9)) >> 10
    q_s = (factor * ramp[1] + (1 << 9)) >> 10
    h_re = common.saturate((s_re * q_c + s_im * q_s + (1 << 19)) >> 20, STORE_BITS)
    h_im = common.saturate((s_im * q_c - s_re * q_s + (1 << 19)) >> 20, STORE_BITS)
    return h_re, h_im


def coherence(u_re, u_im, half):
    """Adjacent-pair sums C and E of one antenna's doubled values u, pairs taken inside each half of the band."""
    u_re = np.asarray(u_re, dtype=np.int64)
    u_im = np.asarray(u_im, dtype=np.int64)
    first = np.r_[0 : half - 1, half : 2 * half - 1]
    a_re, a_im = u_re[first], u_im[first]
    b_re, b_im = u_re[first + 1], u_im[first + 1]
    c_re = int(np.sum(a_re * b_re + a_im * b_im))
    c_im = int(np.sum(a_im * b_re - a_re * b_im))
    energy = int(np.sum(a_re * a_re + a_im * a_im))
    return c_re, c_im, energy


def coherence_fails(c_re, c_im, energy):
    """True when 4 max + 2 min of |C| parts is below E, which a folded fine estimate gives."""
    large, small = max(abs(c_re), abs(c_im)), min(abs(c_re), abs(c_im))
    return 4 * large + 2 * small < energy


def estimate(ces1, ces2, cfg, num_antennas):
    """Bank of a burst from its two CES frames.

    Each frame is (bins_re, bins_im, exponents, ant_use) with bins as
    antennas x N in natural order.
    """
    re1, im1, exp1, use1 = ces1
    re2, im2, exp2, use2 = ces2
    active = [a for a in range(num_antennas) if (use1 >> a) & 1 and (use2 >> a) & 1]
    half = cfg["occ_half"]
    count = 2 * half
    n_act = len(active)

    # Align both symbols to the common exponent
    a1, a2 = {}, {}
    exponent = np.zeros(num_antennas, dtype=np.int64)
    for a in active:
        s1 = least_squares(re1[a], im1[a], cfg)
        s2 = least_squares(re2[a], im2[a], cfg)
        common_exp = max(int(exp1[a]), int(exp2[a]))
        exponent[a] = common_exp
        a1[a] = (rsh(s1[0], common_exp - int(exp1[a])), rsh(s1[1], common_exp - int(exp1[a])))
        a2[a] = (rsh(s2[0], common_exp - int(exp2[a])), rsh(s2[1], common_exp - int(exp2[a])))

    # Common rotation between CES1 and CES2
    c_re = sum(int(np.sum(a2[a][0] * a1[a][0] + a2[a][1] * a1[a][1])) for a in active)
    c_im = sum(int(np.sum(a2[a][1] * a1[a][0] - a2[a][0] * a1[a][1])) for a in active)
    x, y = track.shift_into(c_re, c_im, VECTOR_BITS)
    angle = int(common.cordic(x, y, 0, VECTOR_BITS, CORDIC_STAGES, vectoring=True)[2])
    r_c, r_s = track.phasor(angle, CORDIC_STAGES)

    # Derotate CES2, average, noise energy and smoothing
    divisor = (n_act << VARIANCE_SHIFT) // (4 * half * n_act - 1) if n_act else 0
    h_re = np.zeros((num_antennas, count), dtype=np.int64)
    h_im = np.zeros((num_antennas, count), dtype=np.int64)
    variance = np.zeros(num_antennas, dtype=np.int64)
    codes = np.zeros(num_antennas, dtype=np.int64)
    c_re = c_im = pair_energy = 0
    ramp = ramp_phasors(cfg)
    for a in active:
        w_re, w_im = common.cmult(a2[a][0], a2[a][1], r_c, r_s, DEROTATE_BITS, PHASOR_SHIFT, conjugate=True)
        u_re, u_im = a1[a][0] + w_re, a1[a][1] + w_im
        d_re, d_im = a1[a][0] - w_re, a1[a][1] - w_im
        pair = coherence(u_re, u_im, half)
        c_re, c_im, pair_energy = c_re + pair[0], c_im + pair[1], pair_energy + pair[2]
        energy = int(np.sum(d_re * d_re + d_im * d_im))
        variance[a] = (energy * divisor) >> VARIANCE_SHIFT
        codes[a] = noise_code(variance[a])
        free_re, free_im = ramp_free_sum(a1[a], a2[a], (r_c, r_s), ramp)
        h_re[a], h_im[a] = smooth(free_re, free_im, cfg["smooth_span"], ramp)
    return Estimate(h_re, h_im, exponent, codes, variance, active, (r_c, r_s), angle, (c_re, c_im, pair_energy))
