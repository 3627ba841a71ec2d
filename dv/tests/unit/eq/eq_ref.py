"""Reference of the equalizer arithmetic, written from its specification."""

import hm_common_model as cm

TERM_Z_BITS = 36
SUM_D_BITS = 45
RECIP_BITS = 16
CORDIC_GAIN_INVERSE = 19898


def pack(fields):
    """Pack (value, width) pairs, first pair at the top."""
    word = 0
    for value, width in fields:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def unpack(word, widths):
    values = []
    shift = sum(widths)
    for width in widths:
        shift -= width
        values.append((word >> shift) & ((1 << width) - 1))
    return values


def signed(value, width):
    return value - (1 << width) if value >> (width - 1) else value


def clamp(value, width):
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


def weight(noise):
    """(q_w, w) of one noise variance word."""
    mantissa = noise & 0x7FF or 1
    exponent = noise >> 11
    norm, zeros = cm.normalize(mantissa << 5, 16)
    q = int(cm.recip(int(norm), 16))
    return q, 11 + exponent - int(zeros)


def combine_bin(terms):
    """x_re, x_im, r of one bin from (y, h, noise, delta) of every used antenna."""
    z_re = z_im = d = 0
    for y, h, noise, delta in terms:
        y = complex(int(y.real), int(y.imag))
        h_re, h_im = int(h.real), int(h.imag)
        q, w = weight(noise)
        y_re, y_im = int(y.real), int(y.imag)
        p_re = y_re * h_re + y_im * h_im
        p_im = y_im * h_re - y_re * h_im
        energy = h_re * h_re + h_im * h_im
        d += (energy * q) >> (w + 4)
        shift = w + 6 - delta
        if shift >= 0:
            t_re, t_im = (p_re * q) >> shift, (p_im * q) >> shift
        else:
            t_re, t_im = (p_re * q) << -shift, (p_im * q) << -shift
        z_re += clamp(t_re, TERM_Z_BITS)
        z_im += clamp(t_im, TERM_Z_BITS)
    return divide(z_re, z_im, d)


def divide(z_re, z_im, d):
    if d == 0:
        return 0, 0, 0
    drop = SUM_D_BITS - RECIP_BITS
    zeros = SUM_D_BITS - d.bit_length()
    divisor = (d << zeros) >> drop
    q = int(cm.recip(divisor, 16))
    out = []
    for z in (z_re, z_im):
        scaled = clamp((z << zeros) >> drop, 21)
        out.append(clamp((scaled * q + (1 << 19)) >> 20, 16))
    return out[0], out[1], min(65535, d >> 8)


def correct(x_re, x_im, cpe, slope, k):
    """Corrected output of subcarrier k."""
    c_re = (cpe[0] * CORDIC_GAIN_INVERSE + (1 << 14)) >> 15
    c_im = (cpe[1] * CORDIC_GAIN_INVERSE + (1 << 14)) >> 15
    angle = int(cm.wrap(-(slope * k) << 14, 32))
    p_re, p_im, _ = cm.cordic(c_re, c_im, angle, width=16, stages=16, vectoring=False)
    o_re, o_im = cm.cmult(x_re, x_im, int(p_re), int(p_im), 16, 14)
    return int(o_re), int(o_im)


def data_subcarriers(half, pilots):
    used = set()
    for k in pilots:
        used.update((k, k + 1))
    return [k for k in range(-half, half + 1) if k != 0 and k not in used]


def bit_reverse(value, bits):
    return int(format(value, f"0{bits}b")[::-1], 2)
