"""Bit-exact model of the hm_chest estimate and noise variance."""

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


def smooth(u, span):
    """Smoothed estimate of one antenna's doubled values u, band edges truncated."""
    u = np.asarray(u, dtype=np.int64)
    count = len(u)
    half = (span - 1) // 2
    total = np.cumsum(np.concatenate([[0], u]))
    index = np.arange(count)
    low = np.maximum(index - half, 0)
    high = np.minimum(index + half, count - 1)
    window = total[high + 1] - total[low]
    n = high - low + 1
    factor = np.array([SMOOTH_TABLE[int(k)] for k in n], dtype=np.int64)
    return common.saturate((window * factor + (1 << 15)) >> 16, STORE_BITS)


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
    for a in active:
        w_re, w_im = common.cmult(a2[a][0], a2[a][1], r_c, r_s, DEROTATE_BITS, PHASOR_SHIFT, conjugate=True)
        u_re, u_im = a1[a][0] + w_re, a1[a][1] + w_im
        d_re, d_im = a1[a][0] - w_re, a1[a][1] - w_im
        pair = coherence(u_re, u_im, half)
        c_re, c_im, pair_energy = c_re + pair[0], c_im + pair[1], pair_energy + pair[2]
        energy = int(np.sum(d_re * d_re + d_im * d_im))
        variance[a] = (energy * divisor) >> VARIANCE_SHIFT
        codes[a] = noise_code(variance[a])
        h_re[a] = smooth(u_re, cfg["smooth_span"])
        h_im[a] = smooth(u_im, cfg["smooth_span"])
    return Estimate(h_re, h_im, exponent, codes, variance, active, (r_c, r_s), angle, (c_re, c_im, pair_energy))
