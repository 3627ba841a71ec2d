"""Reference of the channel estimator arithmetic, written from its specification."""

import math

import numpy as np

from hm_common_model import cmult, cordic

CHAN_BITS = 16
ROTATE_START = 9949
SCALE_SHIFT = 28
RECIP = {1: 32768, 2: 16384, 3: 10923, 4: 8192, 5: 6554, 6: 5461, 7: 4681}
WINDOW_ADVANCE = 4
TWIDDLE_SIZE = 2048
OCTANT_COS = [math.floor(16384 * math.cos(2 * math.pi * i / TWIDDLE_SIZE) + 0.5) for i in range(257)]
OCTANT_SIN = [math.floor(16384 * math.sin(2 * math.pi * i / TWIDDLE_SIZE) + 0.5) for i in range(257)]


def seq_bits(count=127):
    """Outputs of the air interface's generator from the all-ones state."""
    state = 0x7F
    bits = []
    for _ in range(count):
        feedback = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | feedback) & 0x7F
        bits.append(feedback)
    return bits


SEQ = seq_bits()


def seq_bit(index):
    return SEQ[index % 127]


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, int(value)))


def rsh(value, shift):
    if shift == 0:
        return int(value)
    return (int(value) + (1 << (shift - 1))) >> shift


def subcarrier(bin_index, fft_size):
    return bin_index - fft_size if bin_index >= fft_size // 2 else bin_index


def occupied(k, half):
    return k != 0 and abs(k) <= half


def ces_value(k, half):
    """Known CES value X(k) of an occupied subcarrier."""
    index = k + half if k < 0 else k + half - 1
    return 1 - 2 * seq_bit(index)


def stored(value, k, half):
    """Least-squares value as stored: sign flip, round off two bits, saturate."""
    flipped = ces_value(k, half) * int(value)
    return saturate((flipped + 2) >> 2, CHAN_BITS)


def leading_shift(re, im, fit_bits=17):
    """Least right shift that brings both parts into [-2^17, 2^17)."""
    shift = 0
    while not (-(1 << fit_bits) <= (re >> shift) < (1 << fit_bits)
               and -(1 << fit_bits) <= (im >> shift) < (1 << fit_bits)):
        shift += 1
    return shift


def phasor(re, im, stages, negate=False):
    """Angle and unit phasor as hm_chest_phasor and hm_track_phasor form them."""
    shift = leading_shift(re, im)
    _, _, angle = cordic(re >> shift, im >> shift, 0, width=18, stages=stages, vectoring=True)
    angle = int(angle)
    turn = -angle if negate else angle
    x, y, _ = cordic(ROTATE_START, 0, turn, width=16, stages=stages, vectoring=False)
    return angle, saturate(int(x), 16), saturate(int(y), 16)


def ramp_index(k, fft_size, span):
    """Twiddle index m of the window-advance ramp of subcarrier k."""
    if span == 1:
        return 0
    log2 = fft_size.bit_length() - 1
    return (k << (13 - log2)) % TWIDDLE_SIZE


def ramp_phasor(index):
    """Entry of the 2048-point twiddle table unfolded from the octant, 1.0 at 2^14."""
    rest = index % 512
    quadrant = index // 512
    if rest <= 256:
        c, s = OCTANT_COS[rest], OCTANT_SIN[rest]
    else:
        c, s = OCTANT_SIN[512 - rest], OCTANT_COS[512 - rest]
    return [(c, s), (-s, c), (-c, -s), (s, -c)][quadrant]


def ramp_free(a1, a2, rot_c, rot_s, p_c, p_s):
    """u' = P u with one rounding, CES2 taken through q = conj(r) P."""
    q_c = (rot_c * p_c + rot_s * p_s + (1 << 13)) >> 14
    q_s = (rot_c * p_s - rot_s * p_c + (1 << 13)) >> 14
    re = a1[0] * p_c - a1[1] * p_s + a2[0] * q_c - a2[1] * q_s
    im = a1[0] * p_s + a1[1] * p_c + a2[1] * q_c + a2[0] * q_s
    return (saturate((re + (1 << 13)) >> 14, 18), saturate((im + (1 << 13)) >> 14, 18))


def restore(total, count, p_c, p_s):
    """Divide the window sum by its count and put the centre bin's ramp back."""
    q_c = (RECIP[count] * p_c + (1 << 9)) >> 10
    q_s = (RECIP[count] * p_s + (1 << 9)) >> 10
    re = total[0] * q_c + total[1] * q_s
    im = total[1] * q_c - total[0] * q_s
    return (saturate((re + (1 << 19)) >> 20, 16), saturate((im + (1 << 19)) >> 20, 16))


def noise_code(variance):
    """16-bit float code, 5-bit exponent above an 11-bit mantissa."""
    if variance < (1 << 11):
        return int(variance)
    exponent = variance.bit_length() - 11
    if exponent > 31:
        return (31 << 11) | 2047
    return (exponent << 11) | (variance >> exponent)


def noise_value(code):
    return (code & 2047) << (code >> 11)


def coherence(sums, active, half):
    """Sums of u(k) conj(u(k+1)) and |u(k)|^2 over adjacent occupied pairs that skip no bin."""
    corr_re = 0
    corr_im = 0
    energy = 0
    for a in active:
        for k in range(-half, half):
            if k in (-1, 0):
                continue
            p = sums[(a, k)]
            c = sums[(a, k + 1)]
            corr_re += p[0] * c[0] + p[1] * c[1]
            corr_im += p[1] * c[0] - p[0] * c[1]
            energy += p[0] ** 2 + p[1] ** 2
    return corr_re, corr_im, energy


def coherence_fails(corr_re, corr_im, energy):
    """The check fails when 4 max(|C_re|, |C_im|) + 2 min(|C_re|, |C_im|) < E."""
    big = max(abs(corr_re), abs(corr_im))
    small = min(abs(corr_re), abs(corr_im))
    return 4 * big + 2 * small < energy


def estimate(ces1, ces2, exp1, exp2, use1, use2, fft_size, half, span):
    """Bank contents after the pass.

    ces1 and ces2 map (antenna, bin) to (re, im) integer bin values. Returns
    the estimate as {(antenna, bin): (re, im)} over every bin, the noise codes,
    the common exponents and the internal values a test may print.
    """
    antennas = len(exp1)
    active = [a for a in range(antennas) if (use1 >> a) & 1 and (use2 >> a) & 1]
    common = [max(exp1[a], exp2[a]) for a in range(antennas)]
    bands = [k for k in range(-half, half + 1) if k != 0]

    # Stored and aligned values
    aligned = {}
    for a in active:
        for k in bands:
            b = k % fft_size
            s1 = [stored(v, k, half) for v in ces1[(a, b)]]
            s2 = [stored(v, k, half) for v in ces2[(a, b)]]
            a1 = [rsh(v, common[a] - exp1[a]) for v in s1]
            a2 = [rsh(v, common[a] - exp2[a]) for v in s2]
            aligned[(a, k)] = (a1, a2)

    # Correlation and phasor
    corr_re = 0
    corr_im = 0
    for (a, k), (a1, a2) in aligned.items():
        corr_re += a2[0] * a1[0] + a2[1] * a1[1]
        corr_im += a2[1] * a1[0] - a2[0] * a1[1]
    angle, rot_c, rot_s = phasor(corr_re, corr_im, 16)

    # Derotation, noise energy and unsmoothed sums
    n_act = len(active)
    scale = (n_act << SCALE_SHIFT) // (4 * half * n_act - 1) if n_act else 0
    codes = [0] * antennas
    sums = {}
    free = {}
    phasors = {k: ramp_phasor(ramp_index(k, fft_size, span)) for k in bands}
    for a in active:
        energy = 0
        for k in bands:
            a1, a2 = aligned[(a, k)]
            w_re, w_im = cmult(a2[0], a2[1], rot_c, rot_s, 17, 14, conjugate=True)
            u = (a1[0] + int(w_re), a1[1] + int(w_im))
            d = (a1[0] - int(w_re), a1[1] - int(w_im))
            energy += d[0] ** 2 + d[1] ** 2
            sums[(a, k)] = u
            free[(a, k)] = ramp_free(a1, a2, rot_c, rot_s, *phasors[k])
        codes[a] = noise_code((energy * scale) >> SCALE_SHIFT)

    corr_re, corr_im, energy = coherence(sums, active, half)

    # Smoothing over the occupied list without the ramp, DC skipped
    h = (span - 1) // 2
    estimate_map = {(a, b): (0, 0) for a in range(antennas) for b in range(fft_size)}
    for a in active:
        for i, k in enumerate(bands):
            window = bands[max(0, i - h):i + h + 1]
            total = (sum(free[(a, j)][0] for j in window), sum(free[(a, j)][1] for j in window))
            estimate_map[(a, k % fft_size)] = restore(total, len(window), *phasors[k])
    return {
        "estimate": estimate_map,
        "noise": codes,
        "common": common,
        "angle": angle,
        "phasor": (rot_c, rot_s),
        "scale": scale,
        "coherence": (corr_re, corr_im, energy),
        "check_fail": coherence_fails(corr_re, corr_im, energy),
    }
