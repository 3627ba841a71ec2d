"""Reference of the ingress conditioning, written from the ingress specification."""

import numpy as np

DC_FRACTION = 20
DC_SHIFT = 16
DC_STATE_WIDTH = 32


def saturate(value, bits=12):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def dc_correction(state, fraction=DC_FRACTION):
    """DC estimate rounded half up to whole LSBs."""
    return (state + (1 << (fraction - 1))) >> fraction


def dc_next(x, state, shift=DC_SHIFT, fraction=DC_FRACTION):
    return state + (((x << fraction) - state) >> shift)


class DcModel:
    """DC removal of one antenna, both components."""

    def __init__(self):
        self.state = [0, 0]

    def step(self, re, im, update=True):
        out = []
        for index, x in enumerate((re, im)):
            d = self.state[index]
            out.append(saturate(x - dc_correction(d)))
            if update:
                self.state[index] = dc_next(x, d)
        return tuple(out)


def dc_remove_stream(x, hold, shift=DC_SHIFT, fraction=DC_FRACTION, state=0):
    """DC removal of one component of one antenna, with the update skipped where `hold` is set."""
    out = []
    for value, frozen in zip((int(v) for v in x), hold):
        out.append(saturate(value - dc_correction(state, fraction)))
        if not frozen:
            state = dc_next(value, state, shift, fraction)
    return np.array(out)


def window_power(samples):
    """power_o of one antenna from its output samples over one window."""
    total = sum(re * re + im * im for re, im in samples)
    return min(total >> 15, 65535)


def agc_step(gain, peak, target):
    if peak >= 4 * target:
        step = -4
    elif 4 * peak >= 5 * target:
        step = -1
    elif 4 * peak < target:
        step = 4
    elif 4 * peak < 3 * target:
        step = 1
    else:
        step = 0
    return max(0, min(127, gain + step))


# Join, late antennas, stalls and drops
JOIN_SKEW = 4
LANE_VISIBLE = 3
STALE_AGE = JOIN_SKEW + LANE_VISIBLE + 2
REJOIN_WINDOW = 1
STALL_MAX = 65535


class JoinRef:
    """Clock-by-clock reference of the join, realignment, stall flags and drop flags.

    Clock n is the n-th clock after reset. The inputs are the clocks in which
    each antenna's samples were accepted at its port, the level of
    burst_active_i and burst_start_i in every clock, and the clipped flag of
    each antenna's samples. Samples are named by their index in their
    antenna's stream. The active mask does not change.
    """

    def __init__(self, mask, antennas=4, stall_timeout=0, clip_limit=4095, period_vectors=136):
        self.mask = mask
        self.antennas = antennas
        self.stall_timeout = stall_timeout
        self.clip_limit = clip_limit
        self.period_vectors = period_vectors

    def run(self, accepts, clocks, burst_active, burst_start=None, clipped=None):
        """Return the emitted samples and the per-clock levels of the flags.

        Each emitted sample is (clock on smp_o, antenna, index or None if
        substituted, time index, vector_last). The flag lists give
        ant_stalled_o, ant_dropped_o and ant_late_o as bit masks per clock.
        """
        count = self.antennas
        burst_start = burst_start or (lambda n: False)
        clipped = clipped or [[] for _ in range(count)]
        active = [bool(self.mask >> a & 1) for a in range(count)]
        lanes = [[] for _ in range(count)]
        pending = [list(enumerate(c)) for c in accepts]
        late = [False] * count
        stalled = [False] * count
        stall_count = [0] * count
        remaining = []
        time_index = 0
        emitted = []
        stalled_levels, dropped_levels, late_levels = [], [], []
        dropped = [False] * count
        clip_drop = [False] * count
        stage = None
        clip_count = [0] * count
        period = 0
        burst_before = False

        for n in range(clocks):
            # Samples reach the head of their lane three clocks after acceptance
            for a in range(count):
                while pending[a] and pending[a][0][1] <= n:
                    lanes[a].append(pending[a].pop(0))
            visible = [bool(lanes[a]) and lanes[a][0][1] + LANE_VISIBLE <= n for a in range(count)]
            stamp = [lanes[a][0][1] if visible[a] else None for a in range(count)]
            stalled_levels.append(sum(1 << a for a in range(count) if stalled[a]))
            dropped_levels.append(sum(1 << a for a in range(count) if dropped[a]))
            late_levels.append(sum(1 << a for a in range(count) if late[a]))
            burst = burst_active(n)
            joined = [active[a] and not late[a] for a in range(count)]
            present = [joined[a] and visible[a] for a in range(count)]

            # Start a vector when the earliest joined head is due
            newly_late = [False] * count
            rejoin = [False] * count
            if not remaining and any(present[a] and stamp[a] + LANE_VISIBLE + JOIN_SKEW <= n for a in range(count)):
                first = min(stamp[a] for a in range(count) if present[a])
                for a in range(count):
                    newly_late[a] = joined[a] and not visible[a]
                    rejoin[a] = (not burst and active[a] and late[a] and visible[a]
                                 and first - REJOIN_WINDOW <= stamp[a] <= first + REJOIN_WINDOW)
                remaining = [(a, not (present[a] or rejoin[a])) for a in range(count) if active[a]]

            # Emit one sample of the running vector
            protected = {a for a, subst in remaining if not subst}
            popped = set()
            loaded = stage
            stage = None
            if remaining:
                a, subst = remaining.pop(0)
                protected.discard(a)
                index = None
                if not subst:
                    index = lanes[a].pop(0)[0]
                    popped.add(a)
                last = not remaining
                stage = (a, index, last)
                emitted.append((n + 2, a, index, time_index, last))
                if last:
                    time_index += 1

            # Drain idle lanes, late lanes in a burst and stale late heads
            for a in range(count):
                if a in popped or a in protected or rejoin[a] or not visible[a]:
                    continue
                if not active[a] or (late[a] and (burst or n - stamp[a] >= STALE_AGE)):
                    lanes[a].pop(0)

            # Clip count of the sample loaded at the end of this clock
            restart = burst_start(n) or (burst and not burst_before)
            base = [0] * count if restart else list(clip_count)
            period_next = 0 if restart else period
            if loaded is not None:
                a, index, last = loaded
                if index is not None and index < len(clipped[a]) and clipped[a][index]:
                    base[a] = min(base[a] + 1, 4095)
                if last:
                    period_next += 1
            over = [active[a] and base[a] > self.clip_limit for a in range(count)]
            if period_next >= self.period_vectors:
                clip_count, period = [0] * count, 0
            else:
                clip_count, period = base, period_next

            # Stall counters
            stall_set = [False] * count
            for a in range(count):
                stall_set[a] = (late[a] and not visible[a] and self.stall_timeout != 0
                                and stall_count[a] >= self.stall_timeout)
                if not late[a] or visible[a]:
                    stall_count[a] = 0
                else:
                    stall_count[a] = min(stall_count[a] + 1, STALL_MAX)

            # Drop flags from the late and clip state of this clock
            if not burst:
                clip_drop = [False] * count
                dropped = [False] * count
            else:
                keep = [False] * count if burst_start(n) else clip_drop
                clip_drop = [keep[a] or over[a] for a in range(count)]
                dropped = [late[a] or clip_drop[a] for a in range(count)]

            # Register the late and stalled state
            for a in range(count):
                if rejoin[a]:
                    late[a] = stalled[a] = False
                else:
                    late[a] = late[a] or newly_late[a]
                    stalled[a] = stalled[a] or stall_set[a]
            burst_before = burst

        return emitted, stalled_levels, dropped_levels, late_levels
