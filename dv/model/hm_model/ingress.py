"""Bit-exact model of the hm_ingress conditioning, power meter and AGC."""

import numpy as np

SAMPLE_MIN = -2048
SAMPLE_MAX = 2047
DC_FRACTION_BITS = 20
DC_SHIFT = 16
POWER_WINDOW = 256
POWER_SHIFT = 15
POWER_MAX = 65535
AGC_RESET = 64
AGC_MAX = 127
AGC_STEP_FULL = 4

# DC freeze timing, counted from the clock in which the last sample of a
# vector is on smp_o. The detector shows the candidate 27 clocks later, the
# sequencer leaves IDLE and burst_active rises one clock after that, and the
# sample loaded at the next edge is the first one that skips the update.
DETECT_LATENCY_CLOCKS = 27
FREEZE_LAG_CLOCKS = DETECT_LATENCY_CLOCKS + 2

# Resume after a streamed burst. hm_ctrl registers the time index of the last
# sample of the burst's last useful vector one clock later, the symbol count
# reaches S the clock after, and the next sample updates again.
RELEASE_LAG_CLOCKS = 3

# Resume after a candidate that is not admitted. The sequencer returns to IDLE
# one clock after its result and the next sample updates again.
IDLE_LAG_CLOCKS = 2


def clipped(x):
    x = np.asarray(x, dtype=np.int64)
    return (x == SAMPLE_MIN) | (x == SAMPLE_MAX)


def sample_clocks(count, position, period):
    """Clock of every sample of one antenna, with vectors `period` clocks apart."""
    return np.arange(count, dtype=np.int64) * period + position


def dc_remove(x, frozen, state=0, start=0, y=None, trajectory=None):
    """Output y and the final DC state for one component of one antenna.

    `frozen` marks the samples that see burst_active_i high, which neither
    update the state nor stop the correction. With `start`, `y` and
    `trajectory` from an earlier call, only the samples from `start` on are
    recomputed from the state recorded before that sample.
    """
    x = np.asarray(x, dtype=np.int64)
    if y is None:
        y = np.empty_like(x)
        trajectory = np.zeros(len(x) + 1, dtype=np.int64)
        trajectory[0] = state
        start = 0
    d = int(trajectory[start])
    half = 1 << (DC_FRACTION_BITS - 1)
    values = x[start:].tolist()
    hold = frozen[start:].tolist()
    for i, value in enumerate(values, start):
        out = value - ((d + half) >> DC_FRACTION_BITS)
        y[i] = SAMPLE_MIN if out < SAMPLE_MIN else SAMPLE_MAX if out > SAMPLE_MAX else out
        if not hold[i - start]:
            d += ((value << DC_FRACTION_BITS) - d) >> DC_SHIFT
        trajectory[i + 1] = d
    return y, d, trajectory


def active_mask(count, position, period, intervals):
    """True for samples whose clock falls inside one of the (start, end) clock intervals."""
    clocks = sample_clocks(count, position, period)
    frozen = np.zeros(count, dtype=bool)
    for start, end in intervals:
        frozen |= (clocks >= start) & (clocks < end)
    return frozen


class Conditioner:
    """Conditioned samples of every active antenna, recomputed only where the freeze intervals change."""

    def __init__(self, re, im, period, initial=None):
        self.re = [np.asarray(v, dtype=np.int64) for v in re]
        self.im = [np.asarray(v, dtype=np.int64) for v in im]
        self.period = period
        self.initial = initial or [(0, 0)] * len(self.re)
        self.state = None

    def run(self, intervals, changed_from=0):
        """Outputs (lists of arrays in antenna order) for clock ranges `intervals` of burst_active_i.

        Samples whose clock is below `changed_from` are taken from the last run.
        """
        out_re, out_im, state = [], [], []
        for position, (x_re, x_im) in enumerate(zip(self.re, self.im)):
            frozen = active_mask(len(x_re), position, self.period, intervals)
            if self.state is None:
                y_re, _, t_re = dc_remove(x_re, frozen, self.initial[position][0])
                y_im, _, t_im = dc_remove(x_im, frozen, self.initial[position][1])
            else:
                y_re, t_re, y_im, t_im = self.state[position]
                first = max(0, -(-(changed_from - position) // self.period))
                first = min(first, len(x_re))
                dc_remove(x_re, frozen, start=first, y=y_re, trajectory=t_re)
                dc_remove(x_im, frozen, start=first, y=y_im, trajectory=t_im)
            state.append((y_re, t_re, y_im, t_im))
            out_re.append(y_re)
            out_im.append(y_im)
        self.state = state
        return out_re, out_im


def condition(re, im, antennas, period, intervals=()):
    """Conditioned samples of every active antenna (lists of arrays, antenna order).

    `intervals` are the clock ranges in which burst_active_i is high. Samples
    of one vector leave in ascending antenna order, one per clock.
    """
    return Conditioner(re, im, period).run(intervals)


def power_windows(y_re, y_im):
    """power_o of one antenna at the end of every complete 256-vector window."""
    energy = np.asarray(y_re, dtype=np.int64) ** 2 + np.asarray(y_im, dtype=np.int64) ** 2
    whole = len(energy) // POWER_WINDOW
    sums = energy[: whole * POWER_WINDOW].reshape(whole, POWER_WINDOW).sum(axis=1)
    return np.minimum(sums >> POWER_SHIFT, POWER_MAX)


def agc_step(code, peak, target, step=AGC_STEP_FULL):
    """One AGC update from the peak window power P and the target T, clamped to +-AGC.STEP."""
    if peak >= 4 * target:
        change = -4
    elif 4 * peak >= 5 * target:
        change = -1
    elif 4 * peak < target:
        change = 4
    elif 4 * peak < 3 * target:
        change = 1
    else:
        change = 0
    change = max(-step, min(step, change))
    return min(max(code + change, 0), AGC_MAX)


def agc_codes(powers, target, frozen=None, code=AGC_RESET, step=AGC_STEP_FULL):
    """Gain code after every window, from the per-antenna window powers (antennas x windows)."""
    powers = np.asarray(powers, dtype=np.int64)
    codes = []
    for window in range(powers.shape[1]):
        if frozen is None or not frozen[window]:
            code = agc_step(code, int(powers[:, window].max()), target, step)
        codes.append(code)
    return codes


def clip_drops(re, im, period, symbol_vectors, clip_limit, active_start, active_end):
    """Vector at which each antenna is dropped for clipping in a burst, or None.

    Symbol periods of `symbol_vectors` start with the first vector after
    burst_active_i rises (vector `active_start`).
    """
    drops = []
    for a in range(len(re)):
        flags = clipped(re[a]) | clipped(im[a])
        drop = None
        stop = min(active_end, len(flags))
        for first in range(active_start, stop, symbol_vectors):
            window = flags[first : min(first + symbol_vectors, stop)]
            running = np.cumsum(window)
            over = np.nonzero(running > clip_limit)[0]
            if len(over):
                drop = first + int(over[0])
                break
        drops.append(drop)
    return drops
