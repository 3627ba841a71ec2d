"""Bit-exact model of the hm_fft transform."""

import numpy as np

TWIDDLE_BITS = 14
TABLE_SIZE = 2048
BIN_WIDTH = 18
OUTPUT_BITS = 16


def twiddle_table():
    i = np.arange(257)
    cos = np.floor(16384 * np.cos(2 * np.pi * i / TABLE_SIZE) + 0.5).astype(np.int64)
    sin = np.floor(16384 * np.sin(2 * np.pi * i / TABLE_SIZE) + 0.5).astype(np.int64)
    return cos, sin


COS, SIN = twiddle_table()


def twiddle(e):
    """Rounded 16384 exp(-j 2 pi e / 2048) from the quarter-wave table."""
    e = np.asarray(e, dtype=np.int64) % TABLE_SIZE
    q, r = e >> 9, e & 511
    low = r <= 256
    c = np.where(low, COS[np.minimum(r, 256)], SIN[np.clip(512 - r, 0, 256)])
    s = np.where(low, SIN[np.minimum(r, 256)], COS[np.clip(512 - r, 0, 256)])
    w_re = np.select([q == 0, q == 1, q == 2], [c, -s, -c], s)
    w_im = np.select([q == 0, q == 1, q == 2], [-s, -c, s], c)
    return w_re, w_im


def rotate(re, im, e):
    """Twiddle multiply, rounded half up by 2^14."""
    w_re, w_im = twiddle(e)
    half = 1 << (TWIDDLE_BITS - 1)
    return (re * w_re - im * w_im + half) >> TWIDDLE_BITS, (re * w_im + im * w_re + half) >> TWIDDLE_BITS


def radix22(re, im):
    """Radix-2^2 recursion on one block; outputs in recursion order."""
    size = len(re)
    if size == 1:
        return re, im
    if size == 2:
        return np.concatenate([re[:1] + re[1:], re[:1] - re[1:]]), np.concatenate([im[:1] + im[1:], im[:1] - im[1:]])
    half, quarter = size // 2, size // 4
    u_re = np.concatenate([re[:half] + re[half:], re[:half] - re[half:]])
    u_im = np.concatenate([im[:half] + im[half:], im[:half] - im[half:]])
    v_re = np.empty(size, dtype=np.int64)
    v_im = np.empty(size, dtype=np.int64)
    for h in (0, 1):
        base = h * half
        a_re, a_im = u_re[base : base + quarter], u_im[base : base + quarter]
        b_re, b_im = u_re[base + quarter : base + half], u_im[base + quarter : base + half]
        if h == 1:
            b_re, b_im = b_im, -b_re
        v_re[base : base + quarter] = a_re + b_re
        v_im[base : base + quarter] = a_im + b_im
        v_re[base + quarter : base + half] = a_re - b_re
        v_im[base + quarter : base + half] = a_im - b_im
    out_re, out_im = [], []
    i = np.arange(quarter)
    for h in (0, 1):
        for k in (0, 1):
            start = h * half + k * quarter
            q_re, q_im = v_re[start : start + quarter], v_im[start : start + quarter]
            if size > 4:
                q_re, q_im = rotate(q_re, q_im, i * (h + 2 * k) * (TABLE_SIZE // size))
                q_re, q_im = radix22(q_re, q_im)
            out_re.append(q_re)
            out_im.append(q_im)
    return np.concatenate(out_re), np.concatenate(out_im)


def transform(re, im):
    """Pipeline output X of one antenna's frame, in output (bit-reversed) order."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    size = len(re)
    n = size.bit_length() - 1
    if n % 2 == 0:
        return radix22(re, im)
    half = size // 2
    top_re, top_im = re[:half] + re[half:], im[:half] + im[half:]
    low_re, low_im = rotate(re[:half] - re[half:], im[:half] - im[half:], np.arange(half) * (TABLE_SIZE // size))
    a = radix22(top_re, top_im)
    b = radix22(low_re, low_im)
    return np.concatenate([a[0], b[0]]), np.concatenate([a[1], b[1]])


def bitrev(values, bits):
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def exponent(re, im, n):
    """Block exponent e = max(0, n + b - 16) from the input peak."""
    peak = int(max(np.max(np.abs(re)), np.max(np.abs(im))))
    return max(0, n + peak.bit_length() - OUTPUT_BITS)


def fft_frame(re, im):
    """Bins of one antenna's frame in output order, their bin numbers and the exponent."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    n = len(re).bit_length() - 1
    e = exponent(re, im, n)
    x_re, x_im = transform(re, im)
    if e:
        x_re = (x_re + (1 << (e - 1))) >> e
        x_im = (x_im + (1 << (e - 1))) >> e
    top = (1 << (BIN_WIDTH - 1)) - 1
    x_re = np.clip(x_re, -top - 1, top)
    x_im = np.clip(x_im, -top - 1, top)
    return x_re, x_im, bitrev(np.arange(len(re)), n), e


def latency(n_fft, n_act):
    """Clocks from a frame's first beat to its first bin."""
    n = n_fft.bit_length() - 1
    return (n_fft - 1) * n_act + n + 6 * ((n - 1) // 2) + 3
