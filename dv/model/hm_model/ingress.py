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


def dc_remove(x, frozen, state=0, start=0, y=None, trajectory=None, substituted=None):
    """Output y and the final DC state for one component of one antenna.

    `frozen` marks the samples that see burst_active_i high, which neither
    update the state nor stop the correction. `substituted` marks the zeros
    of a late antenna, which leave as exact zeros and never update. With
    `start`, `y` and `trajectory` from an earlier call, only the samples
    from `start` on are recomputed from the state recorded before that sample.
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
    zero = [False] * len(values) if substituted is None else substituted[start:].tolist()
    for i, value in enumerate(values, start):
        if zero[i - start]:
            y[i] = 0
            trajectory[i + 1] = d
            continue
        out = value - ((d + half) >> DC_FRACTION_BITS)
        y[i] = SAMPLE_MIN if out < SAMPLE_MIN else SAMPLE_MAX if out > SAMPLE_MAX else out
        if not hold[i - start]:
            d += ((value << DC_FRACTION_BITS) - d) >> DC_SHIFT
        trajectory[i + 1] = d
    return y, d, trajectory


def substitution(count, ranges):
    """True for the vectors of one antenna that the join fills with zeros, from (first, end) ranges."""
    mask = np.zeros(count, dtype=bool)
    for first, end in ranges:
        mask[max(first, 0) : count if end is None else min(end, count)] = True
    return mask


def active_mask(count, position, period, intervals):
    """True for samples whose clock falls inside one of the (start, end) clock intervals."""
    clocks = sample_clocks(count, position, period)
    frozen = np.zeros(count, dtype=bool)
    for start, end in intervals:
        frozen |= (clocks >= start) & (clocks < end)
    return frozen


class Conditioner:
    """Conditioned samples of every active antenna, recomputed only where the freeze intervals change."""

    def __init__(self, re, im, period, initial=None, substituted=None):
        self.re = [np.asarray(v, dtype=np.int64) for v in re]
        self.im = [np.asarray(v, dtype=np.int64) for v in im]
        self.period = period
        self.initial = initial or [(0, 0)] * len(self.re)
        self.substituted = substituted or [np.zeros(len(v), dtype=bool) for v in self.re]
        self.state = None

    def run(self, intervals, changed_from=0):
        """Outputs (lists of arrays in antenna order) for clock ranges `intervals` of burst_active_i.

        Samples whose clock is below `changed_from` are taken from the last run.
        """
        out_re, out_im, state = [], [], []
        for position, (x_re, x_im) in enumerate(zip(self.re, self.im)):
            frozen = active_mask(len(x_re), position, self.period, intervals)
            zero = self.substituted[position]
            if self.state is None:
                y_re, _, t_re = dc_remove(x_re, frozen, self.initial[position][0], substituted=zero)
                y_im, _, t_im = dc_remove(x_im, frozen, self.initial[position][1], substituted=zero)
            else:
                y_re, t_re, y_im, t_im = self.state[position]
                first = max(0, -(-(changed_from - position) // self.period))
                first = min(first, len(x_re))
                dc_remove(x_re, frozen, start=first, y=y_re, trajectory=t_re, substituted=zero)
                dc_remove(x_im, frozen, start=first, y=y_im, trajectory=t_im, substituted=zero)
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


def first_vector(clock, position, period):
    """First vector whose sample at `position` is loaded at or after `clock`."""
    return max(-(-(clock - position) // period), 0)


def clip_drop(flags, first, period_first, end, symbol_vectors, clip_limit):
    """Vector of the first clipped sample that takes one antenna over the limit in a symbol period, or None.

    Counting starts at vector `first` of the antenna. Periods are
    `symbol_vectors` long and start at `period_first`, which is the first
    vector whose vector_last is counted, so the first period of an antenna
    whose own sample of that vector was loaded before the start is one
    vector shorter.
    """
    end = min(end, len(flags))
    if first >= end:
        return None
    edges = list(range(period_first + symbol_vectors, end, symbol_vectors))
    low = first
    for high in [*edges, end]:
        if high <= low:
            continue
        over = np.nonzero(np.cumsum(flags[low:high]) > clip_limit)[0]
        if len(over):
            return low + int(over[0])
        low = high
    return None


def burst_drops(re, im, substituted, period, clip_limit, starts, activities, decisions):
    """Drop vector of every antenna for every admitted burst, or None, under the per-burst drop rules.

    `starts` lists the burst_start_i clock of every candidate the sequencer
    takes, with its symbol period in vectors and whether it was admitted, in
    time order. `activities` are the clock ranges of burst_active_i.
    `decisions` maps a start's index to the vector of its burst_valid, or
    of the release of a candidate that is not admitted. Clocks are those of
    the model, sample q of vector v at v R + q.

    A burst keeps every drop raised from its own start until the next burst
    is admitted or the activity ends, the clip drops of each later candidate
    that is not admitted included, because a restart of the clip counts does
    not undo a drop it holds. A late drop is the first substituted vector,
    and a clip drop the vector of the sample that crosses the limit. An
    antenna already late at the start keeps the first vector of its
    substituted run, which lies before every frame of the burst.
    """
    num = len(re)
    last = num - 1
    count = len(re[0]) if num else 0
    clipped_flags = [(clipped(re[q]) | clipped(im[q])) & ~substituted[q] for q in range(num)]

    def activity_end(clock):
        return next((end for begin, end in activities if begin <= clock < end), clock)

    # Clip drop of every antenna in every start's segment
    segments = []
    for index, (begin, symbol_vectors, _) in enumerate(starts):
        stop = activity_end(begin)
        if index + 1 < len(starts) and starts[index + 1][0] < stop:
            stop = starts[index + 1][0]
        period_first = first_vector(begin, last, period)
        drops = []
        for q in range(num):
            drops.append(clip_drop(clipped_flags[q], first_vector(begin, q, period), period_first,
                                   first_vector(stop, q, period), symbol_vectors, clip_limit))
        segments.append(drops)

    out = {}
    for index, (begin, _, admitted) in enumerate(starts):
        if not admitted:
            continue
        end = activity_end(begin)
        windows = [index]
        late_until = None
        for later in range(index + 1, len(starts)):
            if starts[later][0] >= end:
                break
            if starts[later][2]:
                late_until = decisions[later]
                break
            windows.append(later)
        result = []
        for q in range(num):
            found = [segments[w][q] for w in windows if segments[w][q] is not None]
            found = min(found) if found else None
            low = min(first_vector(begin, q, period), count)
            stop = first_vector(end, q, period) if late_until is None else late_until
            late = np.flatnonzero(substituted[q][low:max(stop, low)])
            if len(late):
                taken = low + int(late[0])

                # Date a drop of the whole burst from the first vector of its substituted run
                if taken == low:
                    joined = np.flatnonzero(~substituted[q][:low])
                    taken = int(joined[-1]) + 1 if len(joined) else 0
                found = taken if found is None else min(found, taken)
            result.append(found)
        out[index] = result
    return out
