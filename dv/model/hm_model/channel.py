"""RF, channel and ADC models of the testbench."""

import numpy as np

ADC_BITS = 12
ADC_MAX = (1 << (ADC_BITS - 1)) - 1

# Tap delays in samples of the four-path channel of "Frequency Offset
# Estimation With Fast Acquisition in OFDM System", Section IV.
TAP_DELAYS = (0, 5, 9, 12)

# The letter's path gains (its equation (10)) are missing from the copy the
# project holds. The project uses an exponential profile of -1 dB per sample
# of delay on the letter's delays instead.
TAP_POWERS_DB = (0.0, -5.0, -9.0, -12.0)

# Single-pole phase noise of "A Phase Tracking Scheme Using Iterative
# Estimation of Residual Frequency Offset in OFDM Systems", Section 2, with
# its 3 dB bandwidth times sample time taken from its Table 1 (50 kHz, 0.1 us).
PHASE_NOISE_BANDWIDTH_TIMES_TS = 50e3 * 0.1e-6


def tap_gains(rng, powers_db=TAP_POWERS_DB, rayleigh=True):
    """Complex tap gains normalized to unit total power."""
    power = 10.0 ** (np.asarray(powers_db) / 10.0)
    power = power / power.sum()
    if not rayleigh:
        return np.sqrt(power).astype(complex)
    draw = (rng.standard_normal(len(power)) + 1j * rng.standard_normal(len(power))) / np.sqrt(2)
    return np.sqrt(power) * draw


def multipath(samples, gains, delays=TAP_DELAYS):
    """Convolve with the tapped delay line, keeping the input length."""
    out = np.zeros(len(samples), dtype=complex)
    for gain, delay in zip(gains, delays):
        out[delay:] += gain * samples[: len(samples) - delay]
    return out


def carrier_offset(samples, epsilon, n_fft, start_phase=0.0, time0=0):
    """Rotate by exp(j 2 pi epsilon t / N), t counted from `time0`."""
    t = np.arange(len(samples)) + time0
    return samples * np.exp(1j * (2 * np.pi * epsilon * t / n_fft + start_phase))


def drifting_offset(samples, epsilon, drift, drift_start, n_fft, start_phase=0.0):
    """Carrier offset epsilon that steps to epsilon + drift at `drift_start`, phase continuous."""
    per_sample = np.full(len(samples), 2 * np.pi * epsilon / n_fft)
    per_sample[drift_start:] += 2 * np.pi * drift / n_fft
    phase = start_phase + np.concatenate([[0.0], np.cumsum(per_sample[:-1])])
    return samples * np.exp(1j * phase)


def phase_noise(count, rms_db, rng, bandwidth_times_ts=PHASE_NOISE_BANDWIDTH_TIMES_TS):
    """Phase noise phi(k) = phi_rms x(k) with x a unit-variance single-pole process."""
    alpha = 2 * np.pi * bandwidth_times_ts
    beta = np.sqrt(2.0 / alpha - 1.0)
    phi_rms = np.sqrt(10.0 ** (rms_db / 10.0))
    psi = rng.standard_normal(count)
    x = np.empty(count)
    state = rng.standard_normal()
    for k in range(count):
        x[k] = state
        state = state + alpha * (beta * psi[k] - state)
    return phi_rms * x


def awgn(samples, snr_db, rng, signal_power=1.0):
    """Add complex white noise at `snr_db` below `signal_power`."""
    sigma2 = signal_power / 10.0 ** (snr_db / 10.0)
    noise = rng.standard_normal(len(samples)) + 1j * rng.standard_normal(len(samples))
    return samples + noise * np.sqrt(sigma2 / 2)


def sample_clock_offset(samples, ppm, taps=16):
    """Resample as a receiver whose clock runs `ppm` fast, windowed-sinc interpolation."""
    count = len(samples)
    times = np.arange(count) * (1.0 + ppm * 1e-6)
    base = np.floor(times).astype(np.int64)
    frac = times - base
    out = np.zeros(count, dtype=complex)
    offsets = np.arange(-taps // 2 + 1, taps // 2 + 1)
    for offset in offsets:
        index = base + offset
        valid = (index >= 0) & (index < count)
        x = frac - offset
        weight = np.sinc(x) * (0.5 + 0.5 * np.cos(np.pi * x / (taps / 2)))
        out[valid] += weight[valid] * samples[index[valid]]
    return out


class GainModel:
    """RF gain stage driven by the AGC code, applied `delay` samples late."""

    def __init__(self, step_db=0.5, code_zero_db=0.0, delay=8, initial_code=0):
        self.step_db = step_db
        self.code_zero_db = code_zero_db
        self.delay = delay
        self.history = [initial_code] * (delay + 1)

    def gain(self, code):
        return 10.0 ** ((self.code_zero_db + self.step_db * code) / 20.0)

    def apply(self, sample, code):
        """Scale one sample with the code seen `delay` samples ago."""
        self.history.append(int(code))
        applied = self.history.pop(0)
        return sample * self.gain(applied)


def clip(samples, full_scale=1.0):
    """Limit I and Q separately to the full scale."""
    return np.clip(samples.real, -full_scale, full_scale) + 1j * np.clip(samples.imag, -full_scale, full_scale)


def adc(samples, full_scale=1.0):
    """Quantize to 12-bit I and Q codes, clipping at full scale."""
    scale = (ADC_MAX + 1) / full_scale
    re = np.clip(np.round(samples.real * scale), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
    im = np.clip(np.round(samples.imag * scale), -ADC_MAX - 1, ADC_MAX).astype(np.int64)
    return re, im


def pack_sample(re, im):
    """AXI tdata word, I in bits 11:0 and Q in bits 23:12."""
    return (int(re) & 0xFFF) | ((int(im) & 0xFFF) << 12)


def unpack_sample(word):
    re = word & 0xFFF
    im = (word >> 12) & 0xFFF
    return re - ((re & 0x800) << 1), im - ((im & 0x800) << 1)


class Scenario:
    """Channel conditions of one burst on every antenna."""

    def __init__(
        self,
        epsilon=0.0,
        snr_db=None,
        multipath=False,
        drift=0.0,
        phase_noise_db=None,
        ppm=0.0,
        gains_db=None,
        backoff_db=12.0,
        clip_antenna=None,
    ):
        self.epsilon = epsilon
        self.snr_db = snr_db
        self.multipath = multipath
        self.drift = drift
        self.phase_noise_db = phase_noise_db
        self.ppm = ppm
        self.gains_db = gains_db
        self.backoff_db = backoff_db
        self.clip_antenna = clip_antenna


def receive(burst, scenario, num_antennas, rng, lead=0, tail=0):
    """Per-antenna float samples at the ADC input, with `lead` and `tail` noise samples.

    Amplitudes are relative to the ADC full scale, with the signal `backoff_db`
    below full scale and a clipped antenna driven 6 dB over it.
    """
    n_fft = burst.fft_size
    tx = np.concatenate([np.zeros(lead, dtype=complex), burst.samples, np.zeros(tail, dtype=complex)])
    phase0 = rng.uniform(0, 2 * np.pi)
    drift_start = lead + 2 * n_fft
    shared_phase = None
    if scenario.phase_noise_db is not None:
        shared_phase = phase_noise(len(tx), scenario.phase_noise_db, rng)
    out = []
    for a in range(num_antennas):
        x = tx
        if scenario.multipath:
            x = multipath(x, tap_gains(rng))
        if scenario.ppm:
            x = sample_clock_offset(x, scenario.ppm)
        x = drifting_offset(x, scenario.epsilon, scenario.drift, drift_start, n_fft, phase0 + rng.uniform(0, 2 * np.pi))
        if shared_phase is not None:
            x = x * np.exp(1j * shared_phase)
        if scenario.snr_db is not None:
            x = awgn(x, scenario.snr_db, rng)
        gain_db = -scenario.backoff_db
        if scenario.gains_db is not None:
            gain_db += scenario.gains_db[a]
        if scenario.clip_antenna == a:
            gain_db = 6.0
        out.append(x * 10.0 ** (gain_db / 20.0))
    return out
