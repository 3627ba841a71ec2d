"""Bit-exact reference of the shared arithmetic blocks.

Every function takes Python ints or NumPy int64 arrays and returns the
values that the RTL blocks of the same name produce.
"""

import math
from fractions import Fraction

import numpy as np

ANGLE_BITS = 32
CORDIC_MAX_STAGES = 30

RECIP_SEED_BITS = 6
RECIP_SEED_FRACTION = 10
RECIP_GUARD_BITS = 4
RECIP_ITERATIONS = 2


def clog2(value):
    """Ceiling log2 with a minimum of 1, as hm_pkg::hm_clog2."""
    return 1 if value <= 1 else (value - 1).bit_length()


def wrap(value, bits):
    """Wrap to a signed two's complement value of the given width."""
    value = np.asarray(value, dtype=np.int64)
    half = np.int64(1) << (bits - 1)
    return ((value + half) & ((np.int64(1) << bits) - 1)) - half


def saturate(value, bits):
    """Clamp to the signed range of the given width."""
    top = (1 << (bits - 1)) - 1
    return np.clip(np.asarray(value, dtype=np.int64), -top - 1, top)


def round_half_up(value, shift):
    """Add half an output LSB and shift right arithmetically."""
    value = np.asarray(value, dtype=np.int64)
    if shift == 0:
        return value
    return (value + (np.int64(1) << (shift - 1))) >> shift


# Multipliers


def mult(a, b):
    """Signed product of hm_mult."""
    return np.asarray(a, dtype=np.int64) * np.asarray(b, dtype=np.int64)


def cmult(a_re, a_im, b_re, b_im, out_width, shift, conjugate=False):
    """Complex product of hm_cmult, rounded half up and saturated."""
    a_re, a_im, b_re, b_im = (np.asarray(v, dtype=object) for v in (a_re, a_im, b_re, b_im))
    if conjugate:
        re = a_re * b_re + a_im * b_im
        im = a_im * b_re - a_re * b_im
    else:
        re = a_re * b_re - a_im * b_im
        im = a_im * b_re + a_re * b_im
    half = (1 << (shift - 1)) if shift else 0
    top = (1 << (out_width - 1)) - 1

    def finish(value):
        value = (value + half) >> shift
        return np.asarray(np.clip(value, -top - 1, top), dtype=np.int64)

    return finish(re), finish(im)


# CORDIC


def cordic_atan_table(stages=CORDIC_MAX_STAGES):
    """Arctangent of 2^-i in units of 2^-32 turn, rounded to nearest."""
    return [round(2.0**ANGLE_BITS * math.atan(2.0**-i) / (2.0 * math.pi)) for i in range(stages)]


def cordic_gain(stages):
    """Gain of the micro-rotations, which the block does not remove."""
    gain = 1.0
    for i in range(stages):
        gain *= math.sqrt(1.0 + 2.0 ** (-2 * i))
    return gain


def cordic_guard_bits(stages):
    return clog2(stages)


def cordic_latency(stages):
    return 2 * stages + 2


def cordic(x, y, z, width=18, stages=16, vectoring=True):
    """hm_cordic outputs (x_o, y_o, z_o) for inputs in LSBs and 2^-32 turns."""
    guard = cordic_guard_bits(stages)
    out_width = width + 2
    int_width = out_width + guard
    table = cordic_atan_table(stages)

    x = np.asarray(x, dtype=np.int64) << guard
    y = np.asarray(y, dtype=np.int64) << guard
    z = wrap(z, ANGLE_BITS)

    # Pre-rotation by half a turn
    if vectoring:
        flip = x < 0
    else:
        flip = ((z >> 31) & 1) != ((z >> 30) & 1)
    x = np.where(flip, -x, x)
    y = np.where(flip, -y, y)
    z = wrap(np.where(flip, z + (1 << 31), z), ANGLE_BITS)

    # Micro-rotations
    for i in range(stages):
        up = (y < 0) if vectoring else (z >= 0)
        x_step = np.where(up, -(y >> i), y >> i)
        y_step = np.where(up, x >> i, -(x >> i))
        z_step = np.where(up, -table[i], table[i])
        x = wrap(x + x_step, int_width)
        y = wrap(y + y_step, int_width)
        z = wrap(z + z_step, ANGLE_BITS)

    x_out = wrap(round_half_up(x, guard), out_width)
    y_out = wrap(round_half_up(y, guard), out_width)
    return x_out, y_out, z


def cordic_angle_bound(stages, magnitude):
    """Vectoring angle error bound in turns for an input of |v| LSBs."""
    guard = cordic_guard_bits(stages)
    radians = math.atan(2.0 ** (1 - stages)) + stages * 2.0 ** (1 - guard) / magnitude
    return radians / (2.0 * math.pi)


def cordic_vector_bound(stages, magnitude):
    """Rotation and magnitude error bound in output LSBs for |v| LSBs."""
    guard = cordic_guard_bits(stages)
    gain = cordic_gain(stages)
    return gain * magnitude * math.atan(2.0 ** (1 - stages)) + stages * 2.0 ** (1 - guard) * gain + 0.5


# Reciprocal


def recip_seed_table():
    """Seed 1/d per interval of d, 10 fraction bits: round(2^18 / (129 + 2k))."""
    return [round(Fraction(1 << 18, 129 + 2 * k)) for k in range(1 << RECIP_SEED_BITS)]


def recip_latency():
    return 10


def recip(d, width=16):
    """hm_recip output for a normalized divisor d (d >> (width-1) == 1)."""
    d = np.asarray(d, dtype=np.int64)
    fraction = width + RECIP_GUARD_BITS
    table = np.array(recip_seed_table(), dtype=np.int64)
    index = (d >> (width - 1 - RECIP_SEED_BITS)) & ((1 << RECIP_SEED_BITS) - 1)
    x = table[index] << (fraction - RECIP_SEED_FRACTION)
    for _ in range(RECIP_ITERATIONS):
        product = (d * x) >> width
        error = (np.int64(2) << fraction) - product
        x = (x * error) >> fraction
    q = (x + (1 << (RECIP_GUARD_BITS - 1))) >> RECIP_GUARD_BITS
    return np.minimum(q, (np.int64(1) << (width + 1)) - 1)


def normalize(value, width=16):
    """hm_normalize outputs (norm_o, shift_o)."""
    value = np.asarray(value, dtype=np.int64)
    shift = np.full(value.shape, width, dtype=np.int64)
    for bit in range(width):
        shift = np.where((value >> bit) & 1 == 1, width - 1 - bit, shift)
    norm = (value << np.minimum(shift, width - 1)) & ((1 << width) - 1)
    norm = np.where(value == 0, 0, norm)
    return norm, shift


# Divider


def divide(dividend, divisor):
    """hm_divider quotient, truncated toward zero."""
    quotient = abs(int(dividend)) // int(divisor)
    return -quotient if dividend < 0 else quotient


def divider_cycles(width=32):
    """Cycles from the cycle with start_i high to the cycle with done_o high."""
    return width + 2
