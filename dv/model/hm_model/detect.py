"""Bit-exact model of the hm_detect correlator, metric and plateau logic."""

from dataclasses import dataclass

import numpy as np

import hm_common_model as common

REDUCE_LIMIT = 127
SUM_BITS = 29
NORM_KEEP = 13
RECIP_WIDTH = 16
METRIC_MAX = 65535
HOLD_MIN = 16
RUN_MAX = 2047
GATE_MAX = (1 << 47) - 1
GATE_MIN = -(1 << 47)
TIME_MASK = (1 << 24) - 1

# Peak quantity K |P| - (2951 E) >> 12, K = 1.64669 being the gain of seven CORDIC stages, so rho = 0.87504
CORDIC_STAGES = 7
SHARE_NUM = 2951
SHARE_SHIFT = 12


@dataclass
class Candidate:
    time: int
    coarse_start: int
    peak_metric: int
    peak_time: int


def reduce(x):
    """Eight-bit detector sample, clamp((x + 8) >>> 4)."""
    return np.clip((np.asarray(x, dtype=np.int64) + 8) >> 4, -REDUCE_LIMIT, REDUCE_LIMIT)


def terms(y_re, y_im, n_fft, first=0, fill=0):
    """Per-vector terms c(t) and f(t) from vector `first` on.

    `fill` is the latest vector at which the raw delay line restarted empty,
    so the terms of the N vectors from it are zero.
    """
    q_re = np.array([reduce(r) for r in y_re])
    q_im = np.array([reduce(i) for i in y_im])
    count = q_re.shape[1]
    c_re = np.zeros(count, dtype=np.int64)
    c_im = np.zeros(count, dtype=np.int64)
    f = np.zeros(count, dtype=np.int64)
    begin = max(first, fill + n_fft)
    if begin < count:
        now_re, now_im = q_re[:, begin:], q_im[:, begin:]
        old_re, old_im = q_re[:, begin - n_fft : count - n_fft], q_im[:, begin - n_fft : count - n_fft]
        c_re[begin:] = np.sum(old_re * now_re + old_im * now_im, axis=0)
        c_im[begin:] = np.sum(old_im * now_re - old_re * now_im, axis=0)
        f[begin:] = np.sum(old_re**2 + old_im**2 + now_re**2 + now_im**2, axis=0)
    return c_re, c_im, f


def window_sums(values, n_fft, first):
    """Running sum over the last N vectors, cleared at vector `first`."""
    out = np.zeros(len(values), dtype=np.int64)
    total = np.cumsum(values[first:])
    lagged = np.concatenate([np.zeros(n_fft, dtype=np.int64), total[:-n_fft]]) if len(total) > n_fft else np.zeros(len(total), dtype=np.int64)
    out[first:] = total - lagged[: len(total)]
    return out


def normalized(p_re, p_im, energy):
    """Sixteen-bit e and p of metric step 2, shifted by the leading zeros of E."""
    energy = np.asarray(energy, dtype=np.int64)
    _, zeros = common.normalize(energy, SUM_BITS)
    shift = np.minimum(zeros, SUM_BITS - 1)
    e = (energy << shift) >> NORM_KEEP
    p_re = (np.asarray(p_re, dtype=np.int64) << shift) >> NORM_KEEP
    p_im = (np.asarray(p_im, dtype=np.int64) << shift) >> NORM_KEEP
    return e, p_re, p_im


def metric(p_re, p_im, energy):
    """M16 = 4 |P|^2 / E^2 in Q0.16 through the normalizer and the reciprocal."""
    energy = np.asarray(energy, dtype=np.int64)
    e, p_re, p_im = normalized(p_re, p_im, energy)
    r = common.recip(np.where(e == 0, 1 << (RECIP_WIDTH - 1), e), RECIP_WIDTH)
    g_re = (p_re * r) >> 15
    g_im = (p_im * r) >> 15
    m16 = np.minimum((g_re * g_re + g_im * g_im) >> 16, METRIC_MAX)
    return np.where(energy == 0, 0, m16)


def gate_terms(c_re, c_im, f, p_re, p_im, energy):
    """d(t) = f m - 4 Re(c p*), with p of metric step 2 and m = max + min / 2 of |p|."""
    _, n_re, n_im = normalized(p_re, p_im, energy)
    zero = np.asarray(energy) == 0
    n_re = np.where(zero, 0, n_re)
    n_im = np.where(zero, 0, n_im)
    a_re, a_im = np.abs(n_re), np.abs(n_im)
    m = np.maximum(a_re, a_im) + (np.minimum(a_re, a_im) >> 1)
    c_re = np.asarray(c_re, dtype=np.int64)
    c_im = np.asarray(c_im, dtype=np.int64)
    return np.asarray(f, dtype=np.int64) * m - 4 * (c_re * n_re + c_im * n_im)


def magnitude(p_re, p_im):
    """K |P| as the x output of the 7-stage vectoring CORDIC on the 29-bit components."""
    p_re = np.atleast_1d(np.asarray(p_re, dtype=np.int64))
    p_im = np.atleast_1d(np.asarray(p_im, dtype=np.int64))
    x, _, _ = common.cordic(p_re, p_im, np.zeros(p_re.shape, dtype=np.int64), SUM_BITS, CORDIC_STAGES, vectoring=True)
    return x


def peak_values(p_re, p_im, energy):
    """Timing metric L = mag(P) - ((2951 E) >> 12) of the peak search."""
    return magnitude(p_re, p_im) - ((SHARE_NUM * np.asarray(energy, dtype=np.int64)) >> SHARE_SHIFT)


def hold_vectors(n_fft):
    """Hold Y = max(16, N/16)."""
    return max(HOLD_MIN, n_fft // 16)


@dataclass
class Correlation:
    m16: np.ndarray
    peak: np.ndarray
    valid: np.ndarray
    gate: np.ndarray


def correlate(y_re, y_im, n_fft, restarts=((0, True),), fill=0):
    """Metric, peak quantity L, window validity and gate term for every vector.

    `restarts` lists (vector, refill) pairs at which the sums restart, in
    time order. Reset is a restart with an empty raw line at vector 0.
    `fill` is the latest refill vector before the first restart listed.
    """
    count = len(y_re[0])
    m16 = np.zeros(count, dtype=np.int64)
    peak = np.zeros(count, dtype=np.int64)
    valid = np.zeros(count, dtype=bool)
    gate = np.zeros(count, dtype=np.int64)
    bounds = list(restarts) + [(count, False)]
    for (first, refill), (end, _) in zip(bounds, bounds[1:]):
        if refill:
            fill = first
        c_re, c_im, f = terms(y_re, y_im, n_fft, first, fill)
        p_re = window_sums(c_re, n_fft, first)
        p_im = window_sums(c_im, n_fft, first)
        energy = window_sums(f, n_fft, first)
        part = slice(first, end)
        m16[part] = metric(p_re[part], p_im[part], energy[part])
        peak[part] = peak_values(p_re[part], p_im[part], energy[part])
        gate[part] = gate_terms(c_re[part], c_im[part], f[part], p_re[part], p_im[part], energy[part])

        # Mark the window valid from the N-th vector after both the restart and the refilled line
        ready = max(first, fill + n_fft) + n_fft - 1
        valid[ready:end] = True
    return Correlation(m16, peak, valid, gate)


def peak_sums(corr):
    """Peak quantity L(t) and its validity, which is that of the window at t."""
    return np.asarray(corr.peak, dtype=np.int64), np.asarray(corr.valid, dtype=bool)


def plateau(corr, sizes, thresholds, plateau_lengths):
    """Candidates and false alarms of the plateau logic.

    `sizes`, `thresholds` and `plateau_lengths` give N, det_threshold and
    det_plateau of the active slot at every vector. Returns (candidates,
    false alarm vectors). A candidate's `time` is the vector whose metric
    raised it.
    """
    mode, run, since, best, best_time, total = "raised", 0, 0, 0, 0, 0
    candidates, alarms = [], []
    m16 = corr.m16.tolist()
    gate = corr.gate.tolist()
    values, ready = peak_sums(corr)
    values, ready = values.tolist(), ready.tolist()

    def raise_candidate(t, n_fft):
        coarse = (best_time - 2 * n_fft + 1) & TIME_MASK
        candidates.append(Candidate(t, coarse, m16[best_time], best_time))

    def accumulate(value):
        return min(max(value, GATE_MIN), GATE_MAX)

    for t in range(len(m16)):
        # Hold the state raised while the window is not valid, so a truncated plateau raises nothing
        if not ready[t]:
            mode, run = "raised", 0
            continue
        level = m16[t]
        threshold = int(thresholds[t])
        length = 4 * int(plateau_lengths[t])
        arm = threshold >> 1
        n_fft = int(sizes[t])
        hold = hold_vectors(n_fft)

        # Update run, peak, hold and gate sum first, then test the candidate rule on the new values
        if mode == "idle":
            if level >= threshold:
                mode, run, since, best, best_time, total = "above", 1, 0, values[t], t, gate[t]
        elif mode == "above":
            if level >= threshold:
                run = min(run + 1, RUN_MAX)
                if values[t] > best:
                    best, best_time, since, total = values[t], t, 0, gate[t]
                else:
                    since = min(since + 1, hold)
                    total = accumulate(total + gate[t])
                if run >= length and since == hold and total >= 0:
                    mode = "raised"
                    raise_candidate(t, n_fft)
            elif run >= length:
                # Stay above through a dip on the rising side, and end a plateau that never settled below the arm level
                total = accumulate(total + gate[t])
                if total >= 0:
                    mode = "raised"
                    raise_candidate(t, n_fft)
                elif level < arm:
                    mode = "idle"
            else:
                mode = "idle"
                alarms.append(t)
        elif level < arm:
            mode = "idle"
    return candidates, alarms
