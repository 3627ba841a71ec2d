"""Bit-exact model of the hm_track common phase and SNR estimate."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

from . import airif, fft

CORDIC_STAGES = 12
VECTOR_BITS = 18
PHASOR_BITS = 16
PHASOR_SEED = 9949

# An all-zero pilot sum bypasses the rotator, because (9949, 0) rotated by 0 gives (16384, -5)
UNIT_PHASOR = (16384, 0)
SNR_MAX = 255
SNR_SCALE = 771
LOG_STEPS = 64
LOG_TABLE = [round(64 * np.log2(1 + (j + 0.5) / 64)) for j in range(LOG_STEPS)]
POLARITY = airif.prbs(127)
TIME_MASK_24 = (1 << 24) - 1
TURNED_BITS = 18
RAMP_INDEX_MASK = 2047


@dataclass
class Correction:
    cpe_cos: int
    cpe_sin: int
    slope: int
    snr: int
    angle: int


def log2_code(x):
    """L(x) = 64 e + T(j), log2 of a positive integer in 1/64 units."""
    e = x.bit_length() - 1
    j = (x >> (e - 6)) & 63 if e >= 6 else (x << (6 - e)) & 63
    return 64 * e + LOG_TABLE[j]


def snr_code(delta_power, sum_power):
    numerator = delta_power - sum_power
    denominator = 2 * sum_power
    if numerator <= 0:
        return 0
    if denominator == 0:
        return SNR_MAX
    code = (SNR_SCALE * (log2_code(numerator) - log2_code(denominator)) + 2048) >> 12
    return min(max(code, 0), SNR_MAX)


def shift_into(value_re, value_im, bits):
    """Shift right (floor) by the least s that brings both parts into the signed range of `bits`."""
    low, high = -(1 << (bits - 1)), 1 << (bits - 1)
    shift = 0
    while not (low <= value_re >> shift < high and low <= value_im >> shift < high):
        shift += 1
    return value_re >> shift, value_im >> shift


def phasor(angle, stages, seed=PHASOR_SEED):
    """Rotation of (seed, 0) by `angle`, saturated to 16 bits."""
    x, y, _ = common.cordic(seed, 0, angle, PHASOR_BITS, stages, vectoring=False)
    return int(common.saturate(x, PHASOR_BITS)), int(common.saturate(y, PHASOR_BITS))


def turn_back(d_re, d_im, ramp):
    """Pair differences rotated by the twiddle W(m_i) of their ramp index."""
    w_re, w_im = fft.twiddle(np.asarray(ramp, dtype=np.int64))
    d_re, d_im = np.asarray(d_re, dtype=np.int64), np.asarray(d_im, dtype=np.int64)
    r_re = common.saturate((d_re * w_re - d_im * w_im + (1 << 13)) >> 14, TURNED_BITS)
    r_im = common.saturate((d_re * w_im + d_im * w_re + (1 << 13)) >> 14, TURNED_BITS)
    return r_re, r_im


def correction(lower_re, lower_im, upper_re, upper_im, symbol, ramp=None):
    """Correction of data symbol `symbol` from its combined pilot pairs (Q3.12 values).

    `ramp` holds the index m_i of every pair's predicted ramp, none for a frame without one.
    """
    lower = np.asarray(lower_re, dtype=np.int64), np.asarray(lower_im, dtype=np.int64)
    upper = np.asarray(upper_re, dtype=np.int64), np.asarray(upper_im, dtype=np.int64)
    d_re, d_im = lower[0] - upper[0], lower[1] - upper[1]
    s_re, s_im = lower[0] + upper[0], lower[1] + upper[1]
    polarity = 1 - 2 * int(POLARITY[symbol % 127])
    r_re, r_im = (d_re, d_im) if ramp is None else turn_back(d_re, d_im, ramp)
    g_re, g_im = polarity * int(r_re.sum()), polarity * int(r_im.sum())

    # Common phase and the phasor that removes it
    if g_re == 0 and g_im == 0:
        angle = 0
        cpe_cos, cpe_sin = UNIT_PHASOR
    else:
        x, y = shift_into(g_re, g_im, VECTOR_BITS)
        angle = int(common.cordic(x, y, 0, VECTOR_BITS, CORDIC_STAGES, vectoring=True)[2])
        cpe_cos, cpe_sin = phasor((-angle) & 0xFFFFFFFF, CORDIC_STAGES)

    # SNR from the pilot differences and sums
    delta_power = int(np.sum(d_re * d_re + d_im * d_im))
    sum_power = int(np.sum(s_re * s_re + s_im * s_im))
    return Correction(cpe_cos, cpe_sin, 0, snr_code(delta_power, sum_power), angle)


# Residual-offset loop, pilot-pair estimate, slope tracking and window shifts

WORD_MASK = (1 << 32) - 1
PAIR_ONE = 1 << 14
SLOPE_HISTORY = 64
UNGATED_FRAMES = 2
SLOPE_ERROR_BITS = 27
SLOPE_BITS = 16
NOISE_MAX = (1 << 26) - 1
LANDING_SYMBOLS = 3


def wrap_int(value, bits):
    half = 1 << (bits - 1)
    return ((int(value) + half) & ((1 << bits) - 1)) - half


def saturate_int(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, int(value)))


def recip16(d):
    return int(common.recip(int(d), 16))


def slope_gains(h):
    """Alpha-beta gains of frame h since the load, in Q1.16."""
    a = round(2 * (2 * h + 1) * 65536 / ((h + 1) * (h + 2)))
    b = round(6 * 65536 / ((h + 1) * (h + 2)))
    return a, b


def noise_gain(h):
    """Weight of frame h in the mean absolute error, in Q1.16."""
    return round(65536 / (h - 1)) if h >= 2 else 0


def level_gain(h):
    """Slope scale of the gate at frame h, 2^16 / (2.5 sqrt(pi/2) sqrt(a_h + 1/4)) with a_h the slope gain."""
    a = 2 * (2 * h + 1) / ((h + 1) * (h + 2))
    return round(65536 / (2.5 * np.sqrt(np.pi / 2) * np.sqrt(a + 0.25)))


def pair_estimate(d_re, d_im, s_re, s_im):
    """Limited opposite-polarity pair estimate f_i in Q1.14 from the pair's difference and sum."""
    n = s_re * d_re + s_im * d_im
    e = d_re * d_re + d_im * d_im
    if e == 0:
        return 0
    if abs(n) >= e:
        return PAIR_ONE if n > 0 else -PAIR_ONE
    z = 33 - e.bit_length()
    divisor = (e << z) >> 17
    m = (n << z) >> 17
    return max(-PAIR_ONE, min(PAIR_ONE, (m * recip16(divisor)) >> 18))


def measured_slope(pairs_x, deltas):
    """Least-squares slope of the pair phases in 2^-18 turn per subcarrier, sigma_d."""
    pairs_x = [int(x) for x in pairs_x]
    deltas = [int(d) for d in deltas]
    count = len(pairs_x)
    sx = sum(pairs_x)
    sxx = sum(x * x for x in pairs_x)
    sd = sum(deltas)
    sxd = sum(x * d for x, d in zip(pairs_x, deltas))
    den = count * sxx - sx * sx
    num = count * sxd - sx * sd
    if den == 0:
        return 0
    z = 32 - den.bit_length()
    q = recip16((den << z) >> 16)
    return saturate_int((num * q + (1 << (44 - z))) >> (45 - z), SLOPE_BITS)


@dataclass
class FrameResult:
    correction: Correction
    update: tuple = None
    shift: tuple = None
    pair_sum: int = 0
    measured_slope: int = 0


class TrackContext:
    """Loop, slope and shift state of one hm_track context."""

    def __init__(self, replay=0):
        self.replay = replay
        self.loaded = False
        self.burst_id = None

    def load(self, burst_id, freq):
        self.loaded = True
        self.burst_id = burst_id
        self.period_index = 0
        self.commanded = freq
        self.reference = freq
        self.landed_shifts = 0
        self.ordered_shifts = 0
        self.slope_state = 0
        self.slope_growth = 0
        self.slope_noise = 0
        self.slope_gate = 0
        self.frames = 0
        self.phase_sum = 0
        self.pair_sum = 0
        self.pair_count = 0
        self.prev_phase = 0
        self.prev_freq = freq
        self.prev_time = 0

    def frame(self, cfg, burst_id, symbol, freq, first_time, lower_re, lower_im, upper_re, upper_im):
        """Correction, update and shift order of one data frame (pilots as Q3.12 integers)."""
        n = cfg["fft_log2"]
        n_fft = 1 << n
        length = n_fft + cfg["cp_len"]
        period = cfg["track_period"]
        freq &= WORD_MASK
        first_time &= TIME_MASK_24
        quantum = 1 << (18 - n)

        # Load the context, or count the shift this frame carries and predict its slope
        if not self.loaded or burst_id != self.burst_id or symbol == 0:
            self.load(burst_id, freq)
            sigma_p = predicted_slope = 0
        else:
            self.landed_shifts += wrap_int(first_time - self.prev_time - length, 24)
            sigma_p = (wrap_int(self.slope_state + (self.slope_growth >> 8), 32) + 128) >> 8
            predicted_slope = saturate_int(sigma_p + self.landed_shifts * quantum, SLOPE_BITS)

        # Place the predicted ramp on every pair
        xs = [2 * wrap_int(k, 11) + 1 for k in cfg["pilot_bin"][: len(lower_re)]]
        ramps = [predicted_slope * x for x in xs]
        indices = [((p + (1 << 7)) >> 8) & RAMP_INDEX_MASK for p in ramps]
        thetas = [((p + (1 << 2)) >> 3) & 0xFFFF for p in ramps]
        corr = correction(lower_re, lower_im, upper_re, upper_im, symbol, indices)
        phase = corr.angle & WORD_MASK

        # Form the pair estimates and the residual pair phases
        polarity = 1 - 2 * int(POLARITY[symbol % 127])
        pair_sum = 0
        deltas = []
        phase16 = (phase >> 16) & 0xFFFF
        for theta, l_re, l_im, u_re, u_im in zip(thetas, lower_re, lower_im, upper_re, upper_im):
            d_re, d_im = int(l_re) - int(u_re), int(l_im) - int(u_im)
            s_re, s_im = int(l_re) + int(u_re), int(l_im) + int(u_im)
            pair_sum += pair_estimate(d_re, d_im, s_re, s_im)
            if d_re == 0 and d_im == 0:
                deltas.append(0)
                continue
            angle = int(common.cordic(polarity * d_re, polarity * d_im, 0, VECTOR_BITS, CORDIC_STAGES, vectoring=True)[2])
            angle16 = ((angle & WORD_MASK) >> 16) & 0xFFFF
            deltas.append(wrap_int(angle16 - theta - phase16, 16))
        sigma_d = measured_slope(xs, deltas)

        # Track the slope against the unshifted window
        self.frames = min(self.frames + 1, SLOPE_HISTORY)
        gain_a, gain_b = slope_gains(self.frames)
        sigma_u = sigma_p + sigma_d
        predicted = wrap_int(self.slope_state + (self.slope_growth >> 8), 32)
        error = saturate_int(sigma_u * 256 - predicted, SLOPE_ERROR_BITS)
        self.slope_state = wrap_int(predicted + ((error * gain_a) >> 16), 32)
        self.slope_growth = wrap_int(self.slope_growth + ((error * gain_b) >> 8), 32)
        if self.frames >= 2:
            spread = min(abs(error), NOISE_MAX)
            self.slope_noise += ((spread - self.slope_noise) * noise_gain(self.frames)) >> 16

        # Apply the fit while it stood out from the noise, and before the gate can open
        applied = self.slope_gate or self.frames <= UNGATED_FRAMES
        sigma_s = (self.slope_state + 128) >> 8 if applied else 0
        level = min(abs(self.slope_state), NOISE_MAX)
        self.slope_gate = int(self.frames >= 2 and level * level_gain(self.frames) >= self.slope_noise << 16)
        corr.slope = saturate_int(sigma_s + self.landed_shifts * quantum, SLOPE_BITS)
        result = FrameResult(corr, pair_sum=pair_sum, measured_slope=sigma_d)

        if not self.replay:
            # Order a window shift once the drift reaches three quarters of a sample
            drift = sigma_s + self.ordered_shifts * quantum
            edge = 3 << (16 - n)
            if drift <= -edge:
                self.ordered_shifts += 1
                result.shift = (burst_id, symbol + LANDING_SYMBOLS, 1)
            elif drift >= edge:
                self.ordered_shifts -= 1
                result.shift = (burst_id, symbol + LANDING_SYMBOLS, 0)

            # Accumulate the period's phase differences and pair estimates
            if self.period_index == 0:
                self.reference = freq
                self.phase_sum = 0
                self.pair_sum = pair_sum
                self.pair_count = len(xs)
            else:
                step_freq = wrap_int(freq - self.prev_freq, 32)
                rotation = (
                    phase - self.prev_phase
                    + ((step_freq * (n_fft - 1)) >> 1)
                    + wrap_int(self.prev_freq - self.reference, 32) * length
                )
                self.phase_sum += wrap_int(rotation, 32)
                self.pair_sum += pair_sum
                self.pair_count += len(xs)

            # Close the period with one update
            if self.period_index == period - 1:
                result.update = (burst_id, symbol + LANDING_SYMBOLS, self.period_update(n, length, period))
        self.prev_phase = phase
        self.prev_freq = freq
        self.prev_time = first_time
        self.period_index = (self.period_index + 1) % period if not self.replay else 0
        return result

    def period_update(self, n, length, period):
        span = (period - 1) * length
        zm = 16 - span.bit_length()
        qm = recip16(span << zm)
        nu_theta = (self.phase_sum * qm) >> (32 - zm)
        zp = 16 - self.pair_count.bit_length()
        qp = recip16(self.pair_count << zp)
        nu_pair = (-self.pair_sum * qp) >> (14 + n - zp)
        branch = (period - 1) * qm << zm
        k = max(-2, min(2, ((nu_pair - nu_theta) * length + (1 << 31)) >> 32))
        estimate = wrap_int(self.reference + nu_theta + k * branch, 32)
        delta = wrap_int(estimate - self.commanded, 32) >> 1
        self.commanded = wrap_int(self.commanded + delta, 32)
        return delta
