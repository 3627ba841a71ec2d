"""Bit-exact model of the hm_demap LLR arithmetic."""

import numpy as np

from . import airif

LLR_FRAC_BITS = 1
LLR_MAX = 31

GAIN = {airif.BPSK: 65536, airif.QPSK: 46341, airif.QAM16: 20724, airif.QAM64: 10112, airif.QAM256: 5026}
THRESHOLDS = {
    airif.BPSK: (),
    airif.QPSK: (),
    airif.QAM16: (2591,),
    airif.QAM64: (2528, 1264),
    airif.QAM256: (2513, 1257, 628),
}


def axis_metrics(x, thresholds):
    """t_0 = x, t_j = |t_(j-1)| - T_j."""
    metrics = [np.asarray(x, dtype=np.int64)]
    for threshold in thresholds:
        metrics.append(np.abs(metrics[-1]) - threshold)
    return metrics


def llr(x_re, x_im, reliability, modulation, frac_bits=LLR_FRAC_BITS):
    """Signed 6-bit LLR lanes (beats x bits) of Q3.12 points with reliability in Q.4."""
    g = (np.asarray(reliability, dtype=np.int64) * GAIN[modulation] + (1 << 7)) >> 8
    if modulation == airif.BPSK:
        metrics = axis_metrics(x_re, ())
    else:
        metrics = axis_metrics(x_re, THRESHOLDS[modulation]) + axis_metrics(x_im, THRESHOLDS[modulation])
    lanes = [np.clip((t * g + (1 << (21 - frac_bits))) >> (22 - frac_bits), -LLR_MAX, LLR_MAX) for t in metrics]
    return np.stack(lanes, axis=1)


def pack_beat(lanes):
    """Data beat word with lane j in bits [6j+5:6j]."""
    word = 0
    for j, value in enumerate(lanes):
        word |= (int(value) & 0x3F) << (6 * j)
    return word
