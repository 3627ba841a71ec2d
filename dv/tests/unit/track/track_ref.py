"""Reference of the pilot tracker arithmetic, written from its specification."""

import math

from chest_ref import phasor, seq_bit

CPE_STAGES = 12
UNIT_PHASOR = 1 << 14
LOG_TABLE = [round(64 * math.log2(1 + (j + 0.5) / 64)) for j in range(64)]


def log64(value):
    """log2 of a positive integer in units of 1/64, from the six bits below the leading one."""
    exponent = value.bit_length() - 1
    index = ((value << 6) >> exponent) & 63
    return 64 * exponent + LOG_TABLE[index]


def snr_code(pilot_power, noise_power):
    numerator = pilot_power - noise_power
    denominator = 2 * noise_power
    if numerator <= 0:
        return 0
    if denominator == 0:
        return 255
    code = (771 * (log64(numerator) - log64(denominator)) + 2048) >> 12
    return max(0, min(255, code))


def correction(pairs, symbol):
    """Phasor, angle and SNR code of one frame; pairs is a list of (Z_l, Z_u) integer tuples."""
    sign = -1 if seq_bit(symbol) else 1
    vector_re = 0
    vector_im = 0
    pilot_power = 0
    noise_power = 0
    for (lower_re, lower_im), (upper_re, upper_im) in pairs:
        delta = (lower_re - upper_re, lower_im - upper_im)
        total = (lower_re + upper_re, lower_im + upper_im)
        vector_re += sign * delta[0]
        vector_im += sign * delta[1]
        pilot_power += delta[0] ** 2 + delta[1] ** 2
        noise_power += total[0] ** 2 + total[1] ** 2
    if vector_re == 0 and vector_im == 0:
        angle, cos, sin = 0, UNIT_PHASOR, 0
    else:
        angle, cos, sin = phasor(vector_re, vector_im, CPE_STAGES, negate=True)
    return {"cos": cos, "sin": sin, "angle": angle, "snr": snr_code(pilot_power, noise_power)}
