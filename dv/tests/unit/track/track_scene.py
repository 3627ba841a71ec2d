"""Combined pilot pairs of a burst with carrier offset, sampling drift and noise.

The scene plays the derotator and the frame scheduler: it applies every
frequency update and window shift at the data symbol the order names, keeps
the derotator phase continuous and moves first_time by the shifts.
"""

import math

import numpy as np

from chest_ref import seq_bit

WORD = 1 << 32
AMPLITUDE = 4096.0


def dirichlet(x, size):
    """Response of one bin to a tone x subcarriers away, phase at the window start."""
    if abs(x) < 1e-12:
        return 1.0 + 0j
    return np.exp(1j * math.pi * x * (size - 1) / size) * math.sin(math.pi * x) / (
        size * math.sin(math.pi * x / size))


def clip16(value):
    return int(max(-32768, min(32767, round(value))))


def spread_bins(size, pairs, half=None, rng=None):
    """Pilot pairs spread over the occupied band, off DC, not overlapping."""
    half = half or int(0.4 * size)
    bins = []
    for i in range(pairs):
        k = int(round(-half + (2 * half - 2) * i / max(pairs - 1, 1)))
        if rng is not None:
            k += int(rng.integers(-2, 3))
        k = max(-half, min(half - 1, k))
        if k in (0, -1):
            k = 1
        while any(abs(k - other) < 2 for other in bins) or k in (0, -1):
            k += 2
        bins.append(k)
    return bins


class Burst:
    """One burst of data frames as hm_eq would hand them to hm_track."""

    def __init__(self, rng, size=512, prefix=32, period=4, bins=None, offset=0.02, ppm=0.0,
                 snr_db=40.0, burst_id=1, replay=0, slot=0, start=1000, freq=0x01234567,
                 phase_noise=0.0):
        self.rng = rng
        self.size = size
        self.prefix = prefix
        self.period = period
        self.bins = bins if bins is not None else spread_bins(size, 8)
        self.length = size + prefix
        self.burst_id = burst_id
        self.replay = replay
        self.slot = slot
        self.word = freq
        self.true_rate = freq + offset / size * WORD
        self.drift_rate = ppm * 1e-6
        self.sigma = AMPLITUDE / math.sqrt(2 * 10 ** (snr_db / 10)) if snr_db is not None else 0.0
        self.phase_noise = phase_noise
        self.noise_phase = 0.0
        self.start = start
        self.symbol = 0
        self.shift = 0
        self.nco_phase = 0.0
        self.previous_time = None
        self.previous_word = None
        self.updates = {}
        self.shifts = {}

    def cfg(self):
        return {"fft_log2": self.size.bit_length() - 1, "cp_len": self.prefix,
                "track_period": self.period, "pilot_pairs": len(self.bins),
                "pilot_bin": sum((b & 0x7FF) << (11 * i) for i, b in enumerate(self.bins)),
                "occ_half": int(0.4 * self.size)}

    def cfg_ref(self):
        return {"fft_log2": self.size.bit_length() - 1, "cp_len": self.prefix,
                "track_period": self.period, "pilot_bin": [b & 0x7FF for b in self.bins]}

    def order(self, update=None, shift=None):
        """Take an order of the tracker; it lands at the data symbol it names."""
        if update is not None:
            self.updates[update["symbol"]] = self.updates.get(update["symbol"], 0) + update["delta"]
        if shift is not None:
            step = 1 if shift["later"] else -1
            self.shifts[shift["symbol"]] = self.shifts.get(shift["symbol"], 0) + step

    def data_error(self, fields, bins):
        """Phase left on data subcarriers k by a correction, in rad, for each k of `bins`."""
        phasor = math.atan2(fields["cpe_sin"], fields["cpe_cos"])
        errors = []
        for k in bins:
            error = (self.truth["phase"] - 2 * math.pi * k * self.truth["drift"] / self.size + phasor
                     - 2 * math.pi * fields["slope"] * k / (1 << 18))
            errors.append(math.remainder(error, 2 * math.pi))
        return errors

    def residual(self):
        """Residual offset of the next frame in subcarriers."""
        return (self.true_rate - self.word) * self.size / WORD

    def drift(self, symbol=None):
        symbol = self.symbol if symbol is None else symbol
        return (symbol + 2) * self.length * self.drift_rate - self.shift

    def next_frame(self):
        """Pairs and descriptor fields of the next data frame."""
        symbol = self.symbol
        self.word = int(self.word + self.updates.pop(symbol, 0))
        self.shift += self.shifts.pop(symbol, 0)
        first_time = self.start + symbol * self.length + self.shift
        if self.previous_time is not None:
            self.nco_phase += self.previous_word * (first_time - self.previous_time)
        residual_turn = (self.true_rate * first_time - self.nco_phase) / WORD
        if self.phase_noise:
            self.noise_phase += self.rng.normal(0.0, self.phase_noise)
        epsilon = (self.true_rate - self.word) * self.size / WORD
        drift = self.drift(symbol)
        polarity = -1 if seq_bit(symbol) else 1
        rotation = np.exp(2j * math.pi * residual_turn + 1j * self.noise_phase)
        pairs = []
        for k in self.bins:
            ramp_l = np.exp(-2j * math.pi * k * drift / self.size)
            ramp_u = np.exp(-2j * math.pi * (k + 1) * drift / self.size)
            lower = polarity * (dirichlet(epsilon, self.size) * ramp_l
                                - dirichlet(1 + epsilon, self.size) * ramp_u)
            upper = polarity * (dirichlet(-1 + epsilon, self.size) * ramp_l
                                - dirichlet(epsilon, self.size) * ramp_u)
            values = []
            for z in (lower, upper):
                z = AMPLITUDE * z * rotation
                if self.sigma:
                    z += self.sigma * (self.rng.standard_normal() + 1j * self.rng.standard_normal())
                values.append((clip16(z.real), clip16(z.imag)))
            pairs.append(tuple(values))
        # Keep the phase that a data subcarrier at DC carries, and the drift against the window
        self.truth = {"phase": float(np.angle(rotation * dirichlet(epsilon, self.size))), "drift": drift}
        desc = {"replay": self.replay, "burst_id": self.burst_id, "slot": self.slot, "symbol": symbol,
                "freq": self.word & (WORD - 1), "first_time": first_time & 0xFFFFFF}
        self.previous_time = first_time
        self.previous_word = self.word
        self.symbol += 1
        return pairs, desc
