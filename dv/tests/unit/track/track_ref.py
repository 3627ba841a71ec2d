"""Reference of the pilot tracker arithmetic, written from its specification."""

import math

from chest_ref import phasor, seq_bit
from hm_common_model import cordic, recip

CPE_STAGES = 12
UNIT_PHASOR = 1 << 14
LOG_TABLE = [round(64 * math.log2(1 + (j + 0.5) / 64)) for j in range(64)]
PAIR_ONE = 1 << 14
SHIFT_LEAD = 3
SYMBOL_LIMIT = 1 << 10
SLOPE_FRACTION = 8
GROWTH_FRACTION = 16
GAIN_FRACTION = 16
GAIN_STEPS = 64
ERROR_BITS = 27
NOISE_BITS = 26
GATE_FRACTION = 16
UNGATED_STEPS = 2
TWIDDLE_SCALE = 1 << 14
TWIDDLE_ENTRIES = [(math.floor(TWIDDLE_SCALE * math.cos(2 * math.pi * i / 2048) + 0.5),
                    math.floor(TWIDDLE_SCALE * math.sin(2 * math.pi * i / 2048) + 0.5)) for i in range(257)]


def slope_gain(step):
    """Gains of the expanding-memory line fit after `step` frames, Q1.16, then held."""
    step = min(step, GAIN_STEPS)
    scale = (step + 1) * (step + 2)
    return (round((2 * (2 * step + 1) << GAIN_FRACTION) / scale),
            round((6 << GAIN_FRACTION) / scale))


def noise_gain(step):
    """Weight 1 / (h - 1) of frame h in the mean absolute error, Q1.16."""
    step = min(step, GAIN_STEPS)
    return round((1 << GAIN_FRACTION) / (step - 1)) if step >= 2 else 0


def level_gain(step):
    """Slope scale 2^16 / (2.5 sqrt(pi/2) sqrt(a_h + 1/4)) of the gate, a_h the slope gain."""
    step = min(step, GAIN_STEPS)
    gain = 2 * (2 * step + 1) / ((step + 1) * (step + 2))
    return round((1 << 16) / (2.5 * math.sqrt(math.pi / 2) * math.sqrt(gain + 0.25)))


def wrap(value, bits):
    """Two's complement value of the low `bits` bits."""
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def recip16(value):
    """hm_recip of a positive integer below 2^16, normalized first; returns (q, z)."""
    shift = 16 - value.bit_length()
    return int(recip(value << shift, 16)), shift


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


def twiddle(index):
    """Rounded 16384 exp(-j 2 pi index / 2048), folded from the first octant."""
    quadrant, rest = divmod(index % 2048, 512)
    cos, sin = TWIDDLE_ENTRIES[rest] if rest <= 256 else TWIDDLE_ENTRIES[512 - rest][::-1]
    return ((cos, -sin), (-sin, -cos), (-cos, sin), (sin, cos))[quadrant]


def ramp_terms(ramp_slope, bin_value):
    """Ramp index m_i in 2^-11 turn and angle theta_i in 2^-16 turn of one pair."""
    product = ramp_slope * (2 * wrap(bin_value, 11) + 1)
    return ((product + (1 << 7)) >> 8) % 2048, ((product + (1 << 2)) >> 3) % (1 << 16)


def rotate(delta, index):
    """Pair difference turned back by the ramp, rounded half up and saturated to 18 bits."""
    w_re, w_im = twiddle(index)
    re = (delta[0] * w_re - delta[1] * w_im + (1 << 13)) >> 14
    im = (delta[0] * w_im + delta[1] * w_re + (1 << 13)) >> 14
    return saturate(re, 18), saturate(im, 18)


def correction(pairs, symbol, ramp_slope=0, bins=None):
    """Phasor, angle and SNR code of one frame; pairs is a list of (Z_l, Z_u) integer tuples.

    ramp_slope is the predicted slope pi_d and bins the pilot map (needed when it is nonzero).
    """
    sign = -1 if seq_bit(symbol) else 1
    vector_re = 0
    vector_im = 0
    pilot_power = 0
    noise_power = 0
    for index, ((lower_re, lower_im), (upper_re, upper_im)) in enumerate(pairs):
        delta = (lower_re - upper_re, lower_im - upper_im)
        total = (lower_re + upper_re, lower_im + upper_im)
        turned = rotate(delta, ramp_terms(ramp_slope, bins[index])[0]) if ramp_slope else delta
        vector_re += sign * turned[0]
        vector_im += sign * turned[1]
        pilot_power += delta[0] ** 2 + delta[1] ** 2
        noise_power += total[0] ** 2 + total[1] ** 2
    if vector_re == 0 and vector_im == 0:
        angle, cos, sin = 0, UNIT_PHASOR, 0
    else:
        angle, cos, sin = phasor(vector_re, vector_im, CPE_STAGES, negate=True)
    return {"cos": cos, "sin": sin, "angle": angle, "snr": snr_code(pilot_power, noise_power)}


def pair_estimate(pair):
    """Limited opposite-polarity estimate f_i in Q1.14 of one pair."""
    (lower_re, lower_im), (upper_re, upper_im) = pair
    delta = (lower_re - upper_re, lower_im - upper_im)
    total = (lower_re + upper_re, lower_im + upper_im)
    numerator = total[0] * delta[0] + total[1] * delta[1]
    energy = delta[0] ** 2 + delta[1] ** 2
    if energy == 0:
        return 0
    if abs(numerator) >= energy:
        return PAIR_ONE if numerator > 0 else -PAIR_ONE
    shift = 33 - energy.bit_length()
    divisor = (energy << shift) >> 17
    scaled = (numerator << shift) >> 17
    q = int(recip(divisor, 16))
    return max(-PAIR_ONE, min(PAIR_ONE, (scaled * q) >> 18))


def pair_angle(pair, symbol, cpe_angle, ramp_angle=0):
    """Residual phase of one pair about the common phase and its ramp, delta_i in 2^-16 turn."""
    sign = -1 if seq_bit(symbol) else 1
    (lower_re, lower_im), (upper_re, upper_im) = pair
    g_re = sign * (lower_re - upper_re)
    g_im = sign * (lower_im - upper_im)
    common = (cpe_angle & 0xFFFFFFFF) >> 16
    if g_re == 0 and g_im == 0:
        return 0
    _, _, z = cordic(g_re, g_im, 0, width=18, stages=CPE_STAGES, vectoring=True)
    angle = (int(z) & 0xFFFFFFFF) >> 16
    return wrap(angle - ramp_angle - common, 16)


def slope_sums(pairs, symbol, cpe_angle, bins, ramp_slope=0):
    """Least-squares terms (Num, Den) of the frame's residual phase slope."""
    xs = [2 * wrap(bins[i], 11) + 1 for i in range(len(pairs))]
    deltas = [pair_angle(pair, symbol, cpe_angle, ramp_terms(ramp_slope, bins[i])[1])
              for i, pair in enumerate(pairs)]
    count = len(pairs)
    sum_x = sum(xs)
    sum_xx = sum(x * x for x in xs)
    sum_d = sum(deltas)
    sum_xd = sum(x * d for x, d in zip(xs, deltas))
    return count * sum_xd - sum_x * sum_d, count * sum_xx - sum_x * sum_x


def measured_slope(numerator, denominator):
    """Slope sigma_d in 2^-18 turn per subcarrier."""
    if denominator == 0:
        return 0
    shift = 32 - denominator.bit_length()
    divisor = (denominator << shift) >> 16
    q = int(recip(divisor, 16))
    return saturate((numerator * q + (1 << (44 - shift))) >> (45 - shift), 16)


class Context:
    def __init__(self):
        self.loaded = False
        self.burst = 0

    def load(self, burst, freq):
        self.loaded = True
        self.burst = burst
        self.position = 0
        self.word = freq
        self.reference = freq
        self.landed = 0
        self.ordered = 0
        self.slope = 0
        self.growth = 0
        self.noise = 0
        self.gate = 0
        self.steps = 0
        self.phase_sum = 0
        self.pair_sum = 0
        self.pair_count = 0
        self.previous = None


class Tracker:
    """Both contexts of the tracker, one call per data frame in pilot order."""

    def __init__(self):
        self.contexts = [Context(), Context()]

    def reset(self):
        self.contexts = [Context(), Context()]

    def frame(self, pairs, desc, cfg):
        """Return (correction fields, update or None, shift or None) of one data frame.

        desc holds replay, burst_id, symbol, freq (signed) and first_time; cfg holds fft_log2,
        cp_len, track_period and pilot_bin (list of 11-bit values).
        """
        symbol = desc["symbol"]
        n = cfg["fft_log2"]
        length = (1 << n) + cfg["cp_len"]
        period = cfg["track_period"]
        quantum = 1 << (18 - n)
        freq = wrap(desc["freq"], 32)
        context = self.contexts[desc["replay"]]
        if not context.loaded or context.burst != desc["burst_id"] or symbol == 0:
            context.load(desc["burst_id"], freq)
        else:
            step = wrap(desc["first_time"] - context.previous["time"] - length, 24)
            context.landed += step

        # Ramp predicted from the state of the context's previous frame
        predicted = wrap(context.slope + (context.growth >> (GROWTH_FRACTION - SLOPE_FRACTION)), 32)
        base_slope = (predicted + (1 << (SLOPE_FRACTION - 1))) >> SLOPE_FRACTION
        ramp_slope = saturate(base_slope + context.landed * quantum, 16)
        base = correction(pairs, symbol, ramp_slope, cfg["pilot_bin"])
        cpe_angle = base["angle"]

        # Slope measure and filter
        numerator, denominator = slope_sums(pairs, symbol, cpe_angle, cfg["pilot_bin"], ramp_slope)
        measured = measured_slope(numerator, denominator)
        unshifted = base_slope + measured
        error = saturate((unshifted << SLOPE_FRACTION) - predicted, ERROR_BITS)
        context.steps = min(context.steps + 1, GAIN_STEPS)
        slope_gain_q, growth_gain_q = slope_gain(context.steps)
        context.slope = wrap(predicted + ((error * slope_gain_q) >> GAIN_FRACTION), 32)
        context.growth = wrap(context.growth + ((error * growth_gain_q) >> (GAIN_FRACTION - SLOPE_FRACTION)), 32)
        noise_max = (1 << NOISE_BITS) - 1
        if context.steps >= 2:
            spread = min(abs(error), noise_max)
            context.noise += ((spread - context.noise) * noise_gain(context.steps)) >> GAIN_FRACTION
        applied = context.gate or context.steps <= UNGATED_STEPS
        filtered = (context.slope + (1 << (SLOPE_FRACTION - 1))) >> SLOPE_FRACTION if applied else 0
        level = min(abs(context.slope), noise_max)
        context.gate = int(context.steps >= 2 and level * level_gain(context.steps) >= context.noise << GATE_FRACTION)
        slope = saturate(filtered + context.landed * quantum, 16)

        fields = {"replay": desc["replay"], "burst_id": desc["burst_id"], "symbol": symbol,
                  "cpe_cos": base["cos"], "cpe_sin": base["sin"], "slope": slope, "snr": base["snr"]}
        info = {"measured": measured, "filtered": filtered, "angle": cpe_angle, "ramp": ramp_slope}
        if desc["replay"]:
            context.previous = {"time": desc["first_time"]}
            return fields, None, None, info

        # Window shift order
        shift = None
        lead = filtered + context.ordered * quantum
        limit = 3 << (16 - n)
        if lead <= -limit:
            context.ordered += 1
            shift = {"replay": 0, "burst_id": context.burst, "symbol": symbol + SHIFT_LEAD, "later": 1}
        elif lead >= limit:
            context.ordered -= 1
            shift = {"replay": 0, "burst_id": context.burst, "symbol": symbol + SHIFT_LEAD, "later": 0}

        # Residual-offset loop
        pair_sum = sum(pair_estimate(pair) for pair in pairs)
        if context.position == 0:
            context.reference = freq
            context.phase_sum = 0
            context.pair_sum = pair_sum
            context.pair_count = len(pairs)
        else:
            prev = context.previous
            step = wrap(freq - prev["freq"], 32) * ((1 << n) - 1) >> 1
            held = wrap(prev["freq"] - context.reference, 32) * length
            context.phase_sum += wrap(cpe_angle - prev["angle"] + step + held, 32)
            context.pair_sum += pair_sum
            context.pair_count += len(pairs)
        update = None
        info["pair_sum"] = pair_sum
        if context.position == period - 1:
            estimate, info["branch"] = self.estimate(context, n, length, period)
            delta = wrap(estimate - context.word, 32) >> 1
            context.word = wrap(context.word + delta, 32)
            update = {"replay": 0, "burst_id": context.burst, "symbol": symbol + SHIFT_LEAD,
                      "delta": delta}
            info["estimate"] = estimate
        context.previous = {"angle": cpe_angle, "freq": freq, "time": desc["first_time"]}
        context.position = 0 if context.position == period - 1 else context.position + 1
        info["word"] = context.word
        if symbol + SHIFT_LEAD >= SYMBOL_LIMIT:
            update = shift = None
        return fields, update, shift, info

    @staticmethod
    def estimate(context, n, length, period):
        """Whole-offset estimate of a finished period, in 2^-32 turn per sample."""
        q_phase, z_phase = recip16((period - 1) * length)
        phase_rate = (context.phase_sum * q_phase) >> (32 - z_phase)
        q_pair, z_pair = recip16(context.pair_count)
        pair_rate = (-context.pair_sum * q_pair) >> (14 + n - z_pair)
        branch_step = ((period - 1) * q_phase) << z_phase
        branch = ((pair_rate - phase_rate) * length + (1 << 31)) >> 32
        branch = max(-2, min(2, branch))
        return wrap(context.reference + phase_rate + branch * branch_step, 32), branch
