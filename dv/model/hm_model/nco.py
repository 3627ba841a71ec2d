"""Bit-exact model of the hm_nco derotator."""

import numpy as np

import hm_common_model as common

PHASE_MASK = (1 << 32) - 1
TIME_MASK = (1 << 24) - 1
ROT_WIDTH = 14
SINE = np.round(8192 * np.sin(2 * np.pi * np.arange(1025) / 4096)).astype(np.int64)


def cos_sin(phase):
    """Table cosine and sine of a 32-bit phase, rounded to 12 bits."""
    p = ((np.asarray(phase, dtype=np.int64) + (1 << 19)) >> 20) & 4095
    k, u = p & 1023, p >> 10
    s_k, s_c = SINE[k], SINE[1024 - k]
    cos = np.select([u == 0, u == 1, u == 2], [s_c, -s_k, -s_c], s_k)
    sin = np.select([u == 0, u == 1, u == 2], [s_k, s_c, -s_k], -s_c)
    return cos, sin


class Context:
    """One derotator context (live or replay).

    An update with a landing symbol applies at the data frame of that symbol;
    one without applies at the next frame.
    """

    def __init__(self):
        self.loaded = False
        self.freq = 0
        self.phase = 0
        self.time = 0
        self.burst_id = None
        self.pending = []

    def update(self, burst_id, delta, symbol=None):
        if self.loaded and burst_id == self.burst_id:
            self.pending.append((symbol, delta))

    def frame(self, kind_ces1, burst_id, freq, first_time, symbol=None):
        """Start phase and word of a frame whose first useful sample is `first_time`.

        `symbol` is the data-symbol index of a data frame and None for the channel-estimation frames.
        """
        if kind_ces1 or not self.loaded or burst_id != self.burst_id:
            self.loaded = True
            self.freq = freq & PHASE_MASK
            self.burst_id = burst_id
            self.pending = []
            start = 0
        else:
            start = (self.phase + self.freq * ((first_time - self.time) & TIME_MASK)) & PHASE_MASK
            due = [delta for landing, delta in self.pending if landing is None or landing == symbol]
            self.pending = [(landing, delta) for landing, delta in self.pending if landing is not None and landing != symbol]
            self.freq = (self.freq + sum(due)) & PHASE_MASK
        self.phase = start
        self.time = first_time & TIME_MASK
        return start, self.freq


def derotate(re, im, n_act, start, freq):
    """Derotate one frame's beats (antennas of one vector consecutive)."""
    re = np.asarray(re, dtype=np.int64)
    im = np.asarray(im, dtype=np.int64)
    vector = np.arange(len(re)) // n_act
    phase = (start + vector * freq) & PHASE_MASK
    cos, sin = cos_sin(phase)
    return common.cmult(re, im, cos, sin, ROT_WIDTH, 12, conjugate=True)


def signed_word(freq):
    freq &= PHASE_MASK
    return freq - (1 << 32) if freq >> 31 else freq


def freq_word(epsilon, n_fft):
    """Frequency word of an offset in subcarrier spacings."""
    return int(round(epsilon / n_fft * 2**32)) & PHASE_MASK
