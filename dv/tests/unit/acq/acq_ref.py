"""Bit-exact reference of the acquisition arithmetic, written from its specification."""

import math

import numpy as np

CAPTURE_WIDTH = 10
DATA_WIDTH = 16
SCALE_SHIFT = 6
COEF_FRACTION = 14
METRIC_MAX = 65535


def sat(value, bits):
    top = (1 << (bits - 1)) - 1
    return np.clip(value, -top - 1, top)


def capture(x):
    """Round half up by two bits and saturate to 10 bits."""
    return sat((np.asarray(x, dtype=np.int64) + 2) >> 2, CAPTURE_WIDTH)


def twiddle_table():
    index = np.arange(1024)
    re = np.floor(16384 * np.cos(2 * np.pi * index / 2048) + 0.5).astype(np.int64)
    im = np.floor(-16384 * np.sin(2 * np.pi * index / 2048) + 0.5).astype(np.int64)
    return re, im


TW_RE, TW_IM = twiddle_table()


def cmult(a_re, a_im, w_re, w_im):
    half = 1 << (COEF_FRACTION - 1)
    re = (a_re * w_re - a_im * w_im + half) >> COEF_FRACTION
    im = (a_im * w_re + a_re * w_im + half) >> COEF_FRACTION
    return sat(re, DATA_WIDTH), sat(im, DATA_WIDTH)


def halve(value):
    return sat((value + 1) >> 1, DATA_WIDTH)


def bitrev(values, bits):
    out = np.zeros_like(values)
    for b in range(bits):
        out |= ((values >> b) & 1) << (bits - 1 - b)
    return out


def sdf(x_re, x_im):
    """Radix-2 decimation in frequency with halving, output in stream order."""
    length = len(x_re)
    stages = int(math.log2(length))
    re = np.array(x_re, dtype=np.int64)
    im = np.array(x_im, dtype=np.int64)
    for s in range(stages - 1, -1, -1):
        delay = 1 << s
        out_re = np.empty_like(re)
        out_im = np.empty_like(im)
        for block in range(0, length, 2 * delay):
            a_re = re[block : block + delay]
            a_im = im[block : block + delay]
            b_re = re[block + delay : block + 2 * delay]
            b_im = im[block + delay : block + 2 * delay]
            out_re[block : block + delay] = halve(a_re + b_re)
            out_im[block : block + delay] = halve(a_im + b_im)
            d_re = halve(a_re - b_re)
            d_im = halve(a_im - b_im)
            index = np.arange(delay) << (10 - s)
            r_re, r_im = cmult(d_re, d_im, TW_RE[index], TW_IM[index])
            out_re[block + delay : block + 2 * delay] = r_re
            out_im[block + delay : block + 2 * delay] = r_im
        re, im = out_re, out_im
    return re, im


def hypothesis(vectors, c, n, mask):
    """Transforms, lane best and norm of one start c.

    vectors maps a time index to an array (antennas, 2) of captured values.
    """
    size = 1 << n
    half = size >> 1
    centre = size + half
    ants = [a for a in range(4) if (mask >> a) & 1]
    q_re = np.zeros(half, dtype=np.int64)
    q_im = np.zeros(half, dtype=np.int64)
    energy = 0
    for j in range(half):
        right = vectors[(c + centre + j) & 0xFFFFFF]
        left = vectors[(c + centre - 1 - j) & 0xFFFFFF]
        for a in ants:
            rr, ri = int(right[a, 0]), int(right[a, 1])
            lr, li = int(left[a, 0]), int(left[a, 1])
            q_re[j] += rr * lr + ri * li
            q_im[j] += ri * lr - rr * li
            energy += rr * rr + ri * ri + lr * lr + li * li
    p_re = sat((q_re + 32) >> SCALE_SHIFT, DATA_WIDTH)
    p_im = sat((q_im + 32) >> SCALE_SHIFT, DATA_WIDTH)
    index = np.arange(half) << (11 - n)
    o_re, o_im = cmult(p_re, p_im, TW_RE[index], TW_IM[index])
    ye_re, ye_im = sdf(p_re, p_im)
    yo_re, yo_im = sdf(o_re, o_im)
    power_e = ye_re * ye_re + ye_im * ye_im
    power_o = yo_re * yo_re + yo_im * yo_im
    bins = bitrev(np.arange(half), n - 1)
    best_power, best_bin = None, None
    for o in range(half):
        if power_e[o] >= power_o[o]:
            cand = (int(power_e[o]), int(2 * bins[o]))
        else:
            cand = (int(power_o[o]), int(2 * bins[o] + 1))
        if best_power is None or cand[0] > best_power:
            best_power, best_bin = cand
    norm = min(energy >> (n + 6), METRIC_MAX)
    return {
        "q": (q_re, q_im),
        "p": (p_re, p_im),
        "power": best_power,
        "bin": best_bin,
        "energy": energy,
        "norm": norm,
    }


def acquire(vectors, c0, n, window, mask):
    """Best start, grid index, peak metric and nonzero flag of the engine."""
    base = c0 - window // 2
    best = None
    for k in range(window // 4):
        for lane in range(4):
            c = base + 4 * k + lane
            h = hypothesis(vectors, c, n, mask)
            square = h["norm"] * h["norm"]
            if best is None or h["power"] * best["square"] > best["power"] * square:
                best = {"start": c & 0xFFFFFF, "power": h["power"], "square": square, "bin": h["bin"]}
    size = 1 << n
    if best["square"] == 0:
        metric = 0
    else:
        metric = min((best["power"] << 16) // best["square"], METRIC_MAX)
    m = best["bin"] - size if best["bin"] >= size // 2 else best["bin"]
    return {"start": best["start"], "offset": m, "metric": metric, "nonzero": best["square"] != 0}


def float_metric(samples, c, n, eps_grid):
    """Float64 metric of start c on a set of trial offsets, for sanity checks."""
    size = 1 << n
    half = size >> 1
    centre = size + half
    j = np.arange(half)
    right = samples[:, c + centre + j]
    left = samples[:, c + centre - 1 - j]
    q = np.sum(right * np.conj(left), axis=0)
    energy = 0.5 * np.sum(np.abs(right) ** 2 + np.abs(left) ** 2)
    out = []
    for eps in eps_grid:
        out.append(np.abs(np.sum(q * np.exp(-2j * np.pi * 2 * eps * j / size))) ** 2 / energy**2)
    return np.array(out)
