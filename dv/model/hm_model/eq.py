"""Bit-exact model of the hm_eq combiner, reciprocal and corrected readout."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

from . import airif

RECIP_WIDTH = 16
Z_BITS = 36
D_BITS = 45
DIVISOR_SHIFT = D_BITS - RECIP_WIDTH
ZT_BITS = 21
OUT_BITS = 16
RELIABILITY_MAX = 65535
GAIN_COMPENSATION = 19898
CORDIC_STAGES = 16
PHASOR_BITS = 16


@dataclass
class Weight:
    q: int
    w: int


def weight(code):
    """1/sigma^2 = q 2^(-16-w) from the noise-variance code."""
    exponent = (code >> 11) & 31
    mantissa = code & 2047 or 1
    d = mantissa << 5
    norm, zeros = common.normalize(d, RECIP_WIDTH)
    q = int(common.recip(int(norm), RECIP_WIDTH))
    return Weight(q, 11 + exponent - int(zeros))


def shift_signed(value, shift):
    """Floor of value / 2^shift, or value << -shift for a negative shift (Python ints)."""
    return value >> shift if shift >= 0 else value << -shift


def combine(y_re, y_im, exponents, h_re, h_im, bank_exponents, weights, antennas):
    """Z and D of every bin (Python int arrays) over the contributing antennas.

    `y_*` and `h_*` are antennas x bins, exponents per antenna.
    """
    count = y_re.shape[1]
    z_re = np.zeros(count, dtype=object)
    z_im = np.zeros(count, dtype=object)
    d = np.zeros(count, dtype=object)
    z_top = 1 << (Z_BITS - 1)
    for a in antennas:
        yr, yi = y_re[a].astype(object), y_im[a].astype(object)
        hr, hi = h_re[a].astype(object), h_im[a].astype(object)
        p_re = yr * hr + yi * hi
        p_im = yi * hr - yr * hi
        energy = hr * hr + hi * hi
        q, w = weights[a].q, weights[a].w
        d_a = np.array([(int(e) * q) >> (w + 4) for e in energy], dtype=object)
        shift = w + 6 - (int(exponents[a]) - int(bank_exponents[a]))
        za_re = np.array([min(max(shift_signed(int(v) * q, shift), -z_top), z_top - 1) for v in p_re], dtype=object)
        za_im = np.array([min(max(shift_signed(int(v) * q, shift), -z_top), z_top - 1) for v in p_im], dtype=object)
        z_re, z_im, d = z_re + za_re, z_im + za_im, d + d_a
    return z_re, z_im, d


def divide(z_re, z_im, d):
    """x = Z / D in Q3.12 and the reliability, per bin."""
    count = len(d)
    x_re = np.zeros(count, dtype=np.int64)
    x_im = np.zeros(count, dtype=np.int64)
    rel = np.zeros(count, dtype=np.int64)
    zt_top = 1 << (ZT_BITS - 1)
    out_top = 1 << (OUT_BITS - 1)
    for i in range(count):
        value = int(d[i])
        if value == 0:
            continue
        zeros = D_BITS - value.bit_length()
        divisor = (value << zeros) >> DIVISOR_SHIFT
        q = int(common.recip(divisor, RECIP_WIDTH))
        for part, out in ((z_re, x_re), (z_im, x_im)):
            zt = min(max((int(part[i]) << zeros) >> DIVISOR_SHIFT, -zt_top), zt_top - 1)
            out[i] = min(max((zt * q + (1 << 19)) >> 20, -out_top), out_top - 1)
        rel[i] = min(RELIABILITY_MAX, value >> 8)
    return x_re, x_im, rel


def correct(x_re, x_im, cpe_cos, cpe_sin, slope, subcarriers):
    """Corrected Q3.12 values of the given subcarriers."""
    c_re = (cpe_cos * GAIN_COMPENSATION + (1 << 14)) >> 15
    c_im = (cpe_sin * GAIN_COMPENSATION + (1 << 14)) >> 15
    k = np.asarray(subcarriers, dtype=np.int64)
    theta = common.wrap(-(slope * k) * (1 << 14), 32)
    p_re, p_im, _ = common.cordic(np.full(len(k), c_re), np.full(len(k), c_im), theta, PHASOR_BITS, CORDIC_STAGES, vectoring=False)
    return common.cmult(x_re, x_im, p_re, p_im, OUT_BITS, 14)


def occupied_index(cfg):
    """Position in the occupied list of every data subcarrier and of both halves of every pilot pair."""
    index = {k: i for i, k in enumerate(airif.occupied(cfg))}
    data = np.array([index[k] for k in airif.data_subcarriers(cfg)], dtype=np.int64)
    lower = np.array([index[k] for k, _ in airif.pilot_subcarriers(cfg)], dtype=np.int64)
    upper = np.array([index[k] for _, k in airif.pilot_subcarriers(cfg)], dtype=np.int64)
    return data, lower, upper
