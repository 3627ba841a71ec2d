"""Bit-exact model of the hm_fft transform and its start rule."""

import math

import numpy as np

TABLE_SIZE = 2048
TWIDDLE_SHIFT = 14
BIN_WIDTH = 18


def _round_half_up(value):
    return int(math.floor(value + 0.5))


OCTANT = [
    (
        _round_half_up(16384 * math.cos(2 * math.pi * i / TABLE_SIZE)),
        _round_half_up(16384 * math.sin(2 * math.pi * i / TABLE_SIZE)),
    )
    for i in range(TABLE_SIZE // 8 + 1)
]


def twiddle(index):
    """Return (re, im) of the table twiddle W(index), index in 0..2047."""
    quadrant, rest = divmod(index, TABLE_SIZE // 4)
    if rest <= TABLE_SIZE // 8:
        cos_part, sin_part = OCTANT[rest]
    else:
        sin_part, cos_part = OCTANT[TABLE_SIZE // 4 - rest]
    return [
        (cos_part, -sin_part),
        (-sin_part, -cos_part),
        (-cos_part, sin_part),
        (sin_part, cos_part),
    ][quadrant]


def _twiddle_arrays(exponents, size):
    """Integer twiddle parts for T_size^e over an array of exponents e."""
    step = TABLE_SIZE // size
    pairs = [twiddle((int(e) * step) % TABLE_SIZE) for e in exponents]
    return (
        np.array([p[0] for p in pairs], dtype=np.int64),
        np.array([p[1] for p in pairs], dtype=np.int64),
    )


def _cmul(re, im, w_re, w_im):
    half = 1 << (TWIDDLE_SHIFT - 1)
    out_re = (re * w_re - im * w_im + half) >> TWIDDLE_SHIFT
    out_im = (re * w_im + im * w_re + half) >> TWIDDLE_SHIFT
    return out_re, out_im


def _radix4_step(re, im, size):
    """Run the radix-2^2 recursion on consecutive blocks of `size`."""
    blocks = re.size // size
    re = re.reshape(blocks, size).copy()
    im = im.reshape(blocks, size).copy()
    half = size // 2
    quarter = size // 4

    # First butterfly
    u_re = np.concatenate([re[:, :half] + re[:, half:], re[:, :half] - re[:, half:]], axis=1)
    u_im = np.concatenate([im[:, :half] + im[:, half:], im[:, :half] - im[:, half:]], axis=1)

    # Second butterfly with -j on the lower half
    v_re = np.empty_like(u_re)
    v_im = np.empty_like(u_im)
    for h in (0, 1):
        base = h * half
        p_re = u_re[:, base : base + quarter]
        p_im = u_im[:, base : base + quarter]
        q_re = u_re[:, base + quarter : base + half]
        q_im = u_im[:, base + quarter : base + half]
        if h == 1:
            q_re, q_im = q_im, -q_re
        v_re[:, base : base + quarter] = p_re + q_re
        v_im[:, base : base + quarter] = p_im + q_im
        v_re[:, base + quarter : base + half] = p_re - q_re
        v_im[:, base + quarter : base + half] = p_im - q_im

    # Twiddles, then recurse on the quarters
    if size > 4:
        offsets = np.arange(quarter)
        for r in range(4):
            h, k = r >> 1, r & 1
            w_re, w_im = _twiddle_arrays(offsets * (h + 2 * k), size)
            cols = slice(r * quarter, (r + 1) * quarter)
            v_re[:, cols], v_im[:, cols] = _cmul(v_re[:, cols], v_im[:, cols], w_re, w_im)
        v_re = v_re.reshape(-1)
        v_im = v_im.reshape(-1)
        return _radix4_step(v_re, v_im, quarter)
    return v_re.reshape(-1), v_im.reshape(-1)


def transform(x_re, x_im):
    """Return the 26-bit pipeline output of one antenna in output order."""
    re = np.asarray(x_re, dtype=np.int64)
    im = np.asarray(x_im, dtype=np.int64)
    size = re.size
    log2 = size.bit_length() - 1
    if log2 % 2:
        half = size // 2
        a_re, b_re = re[:half], re[half:]
        a_im, b_im = im[:half], im[half:]
        w_re, w_im = _twiddle_arrays(np.arange(half), size)
        d_re, d_im = _cmul(a_re - b_re, a_im - b_im, w_re, w_im)
        re = np.concatenate([a_re + b_re, d_re])
        im = np.concatenate([a_im + b_im, d_im])
        return _radix4_step(re, im, half) if half >= 4 else (re, im)
    return _radix4_step(re, im, size)


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)


def exponent(x_re, x_im, log2):
    peak = int(max(np.max(np.abs(x_re)), np.max(np.abs(x_im))))
    return max(0, log2 + peak.bit_length() - 16)


def scale(value, shift):
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    low = -(1 << (BIN_WIDTH - 1))
    return np.clip(value, low, -low - 1)


def fft_antenna(x_re, x_im):
    """Return (re, im, exponent) of one antenna's bins in output order."""
    size = len(x_re)
    log2 = size.bit_length() - 1
    shift = exponent(x_re, x_im, log2)
    re, im = transform(x_re, x_im)
    return scale(re, shift), scale(im, shift), shift


def fft_frame(samples):
    """Model one frame.

    `samples` is a list over active antennas (ascending) of complex integer
    arrays of length N. Returns the output beats as a list of
    (bin, lane, re, im) and the exponents per lane.
    """
    size = len(samples[0])
    log2 = size.bit_length() - 1
    results = [fft_antenna(np.real(s).astype(np.int64), np.imag(s).astype(np.int64)) for s in samples]
    beats = []
    for position in range(size):
        natural = bit_reverse(position, log2)
        for lane, (re, im, _) in enumerate(results):
            beats.append((natural, lane, int(re[position]), int(im[position])))
    return beats, [r[2] for r in results]


def latency(size, lanes):
    log2 = size.bit_length() - 1
    return (size - 1) * lanes + log2 + 6 * ((log2 - 1) // 2) + 3


def sqnr_db(x, bins_re, bins_im, shift):
    """SQNR of one antenna's natural-order bins against numpy's FFT."""
    reference = np.fft.fft(np.asarray(x, dtype=np.complex128)) / (1 << shift)
    got = np.asarray(bins_re, dtype=np.float64) + 1j * np.asarray(bins_im, dtype=np.float64)
    noise = np.sum(np.abs(got - reference) ** 2)
    signal = np.sum(np.abs(reference) ** 2)
    return 10 * math.log10(signal / max(noise, 1e-30))


def start_lead(size, lanes, period):
    """Vectors by which a frame may start before its last vector."""
    quotient = (256 * (size - 1)) // period
    return (lanes * quotient) >> 8
