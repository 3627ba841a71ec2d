"""Bit-exact model of the hm_acq hypothesis engine and pair stream."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

CAPTURE_BITS = 10
WORD_BITS = 16
TWIDDLE_SHIFT = 14
PAIR_SHIFT = 6
METRIC_MAX = 65535
K_ACQ = 122
LANES = 4


def capture(x):
    """Ten-bit capture value sat10((x + 2) >>> 2)."""
    return common.saturate((np.asarray(x, dtype=np.int64) + 2) >> 2, CAPTURE_BITS)


def twiddle(index):
    """T(i) = rounded 16384 exp(-j 2 pi i / 2048)."""
    angle = 2 * np.pi * np.asarray(index, dtype=np.int64) / 2048
    return np.floor(16384 * np.cos(angle) + 0.5).astype(np.int64), np.floor(-16384 * np.sin(angle) + 0.5).astype(np.int64)


def twiddle_mult(re, im, index):
    w_re, w_im = twiddle(index)
    return common.cmult(re, im, w_re, w_im, WORD_BITS, TWIDDLE_SHIFT)


def sdf_transform(re, im, n):
    """N/2-point radix-2 DIF of the acquisition engine, rows are lanes, output order."""
    re = np.array(re, dtype=np.int64)
    im = np.array(im, dtype=np.int64)
    lanes, size = re.shape
    for s in range(n - 2, -1, -1):
        delay = 1 << s
        blocks_re = re.reshape(lanes, -1, 2 * delay)
        blocks_im = im.reshape(lanes, -1, 2 * delay)
        a_re, b_re = blocks_re[:, :, :delay], blocks_re[:, :, delay:]
        a_im, b_im = blocks_im[:, :, :delay], blocks_im[:, :, delay:]
        sum_re = common.saturate((a_re + b_re + 1) >> 1, WORD_BITS)
        sum_im = common.saturate((a_im + b_im + 1) >> 1, WORD_BITS)
        diff_re = common.saturate((a_re - b_re + 1) >> 1, WORD_BITS)
        diff_im = common.saturate((a_im - b_im + 1) >> 1, WORD_BITS)
        index = np.arange(delay) << (10 - s)
        diff_re, diff_im = twiddle_mult(diff_re, diff_im, np.broadcast_to(index, diff_re.shape))
        re = np.concatenate([sum_re, diff_re], axis=2).reshape(lanes, size)
        im = np.concatenate([sum_im, diff_im], axis=2).reshape(lanes, size)
    return re, im


def bitrev(values, bits):
    values = np.asarray(values, dtype=np.int64)
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


@dataclass
class Result:
    locked: bool
    start: int
    coarse_offset: int
    peak_metric: int
    grid_index: int = 0
    power: int = 0
    gain: int = 0


@dataclass
class LaneScore:
    start: int
    power: int
    gain: int
    grid_index: int


def lane_scores(v_re, v_im, starts, n):
    """Best power, energy G and grid index of every hypothesis start in `starts`.

    `v_re` and `v_im` are capture values (antennas x vectors) of the masked
    antennas, indexed by time index.
    """
    half = 1 << (n - 1)
    middle = 3 * half
    j = np.arange(half)
    starts = np.asarray(starts, dtype=np.int64)
    right = starts[:, None] + middle + j[None, :]
    left = starts[:, None] + middle - 1 - j[None, :]
    r_re, r_im = v_re[:, right], v_im[:, right]
    l_re, l_im = v_re[:, left], v_im[:, left]

    # Form the pair products and scale them to 16 bits
    q_re = np.sum(r_re * l_re + r_im * l_im, axis=0)
    q_im = np.sum(r_im * l_re - r_re * l_im, axis=0)
    p_re = common.saturate((q_re + 32) >> PAIR_SHIFT, WORD_BITS)
    p_im = common.saturate((q_im + 32) >> PAIR_SHIFT, WORD_BITS)

    # Even and odd grid points
    o_re, o_im = twiddle_mult(p_re, p_im, np.broadcast_to(j << (11 - n), p_re.shape))
    e_re, e_im = sdf_transform(p_re, p_im, n)
    o_re, o_im = sdf_transform(o_re, o_im, n)
    power_even = e_re * e_re + e_im * e_im
    power_odd = o_re * o_re + o_im * o_im

    # Best output of each lane, even on a tie, first output on a tie
    odd_wins = power_odd > power_even
    power = np.where(odd_wins, power_odd, power_even)
    best = np.argmax(power, axis=1)
    bins = bitrev(best, n - 1)
    grid = 2 * bins + odd_wins[np.arange(len(starts)), best]

    # Lane energy
    energy = np.sum(r_re**2 + r_im**2 + l_re**2 + l_im**2, axis=(0, 2))
    gain = energy >> (n + 6)
    return [LaneScore(int(c), int(power[i, best[i]]), int(gain[i]), int(grid[i])) for i, c in enumerate(starts)]


def acquire(v_re, v_im, coarse, n, window, threshold, oldest=0):
    """Acquisition result for coarse start `coarse` (time indices from reset, no wrap).

    `oldest` is the first time index in the capture ring.
    """
    n_fft = 1 << n
    if coarse + n_fft - window // 2 < oldest:
        return Result(False, coarse, 0, 0)
    starts = coarse - window // 2 + np.arange(window)
    scores = lane_scores(v_re, v_im, starts, n)
    best = scores[0]
    for lane in scores[1:]:
        if lane.power * best.gain**2 > best.power * lane.gain**2:
            best = lane
    if best.gain == 0:
        metric = 0
    else:
        metric = min(common.divide(best.power << 16, best.gain**2), METRIC_MAX)
    offset = best.grid_index if best.grid_index < n_fft // 2 else best.grid_index - n_fft
    locked = best.gain != 0 and metric >= threshold
    return Result(locked, best.start, offset, metric, best.grid_index, best.power, best.gain)


def pairs(v_re, v_im, start, n):
    """Right and left capture values (antennas x lags) of the chosen block."""
    half = 1 << (n - 1)
    j = np.arange(half)
    right = start + 3 * half + j
    left = start + 3 * half - 1 - j
    return v_re[:, right], v_im[:, right], v_re[:, left], v_im[:, left]


def engine_clocks(n, window):
    """Clocks from the engine start to the result."""
    half = 1 << (n - 1)
    return (window // LANES) * half + half + 3 * (n - 1) + K_ACQ
