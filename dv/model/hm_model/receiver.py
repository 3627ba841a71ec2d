"""Transaction-level bit-exact receiver: antenna samples in, LLR records out."""

from __future__ import annotations

from dataclasses import dataclass, field

import numpy as np

from . import acq, airif, chest, demap, detect, eq, fft, fine, ingress, nco, replay, track

TIME_MASK = (1 << 24) - 1
TIME_SIGN = 1 << 23
ID_MASK = 255
DEFAULT_LOCK_THRESHOLD = 0x4000
DEFAULT_CLIP_LIMIT = 8
PAIR_LEAD_CLOCKS = 2

# Coherence cut timing on an idle transform, in clocks. The candidate leaves the
# detector 27 clocks after its vector, the engine starts one clock later, and the
# pairs follow the result by 2 clocks (Acquisition section). The fine estimate
# follows the last pair by 65 clocks (Fine section). The CES1 request is taken 28
# clocks after the fine estimate, once the sequencer has admitted the burst and
# the scheduler has its sample-period quotient. CES2 is taken in the clock after
# CES1's last beat is read, and its first beat leaves 3 clocks later (FFT
# section). hm_chest reports the failed check N + 101 clocks after CES2's last
# bin (Channel estimator section), and the failure reaches the sequencer 11
# clocks after that, which cuts the burst and drops burst_active in the next
# clock. The 28 and 11 clocks were measured at N = 128 with four antennas,
# because the specifications give these two steps only as ranges.
CUT_CANDIDATE_CLOCKS = 27 + 1
CUT_FINE_CLOCKS = PAIR_LEAD_CLOCKS + 65
CUT_REQUEST_CLOCKS = 28
CUT_BEAT_CLOCKS = 3
CUT_CHECK_CLOCKS = 101
CUT_REPORT_CLOCKS = 11 + 1

# Cut causes of LB_RESULT
CAUSE_PREEMPTION = 1
CAUSE_OVERFLOW = 2
CAUSE_ANTENNAS = 3
CAUSE_TIMEOUT = 4
CAUSE_REPLAY_TIMEOUT = 5
CAUSE_COHERENCE = 6


@dataclass
class Options:
    """Settings of the front-end registers and the timing choices of the model."""

    lock_threshold: int = DEFAULT_LOCK_THRESHOLD
    clip_limit: int = DEFAULT_CLIP_LIMIT
    freeze_lag: int = ingress.FREEZE_LAG_CLOCKS
    release_lag: int = ingress.RELEASE_LAG_CLOCKS
    idle_lag: int = ingress.IDLE_LAG_CLOCKS
    num_antennas: int = 4
    enabled: bool = True
    track_loop: bool = True
    replay_decisions: dict = None
    dc_state: list = None
    coherence_check: bool = False
    substituted: dict = None
    request_vectors: dict = None

    # Cuts that the model cannot time (antenna loss, timeout, overflow), by burst id, as
    # (kept symbols, cause, last vector loaded with burst_active high)
    cuts: dict = None

    # Replay aborts by burst id, as the data symbols that the abort keeps (last valid + 1, 0 for none valid)
    replay_aborts: dict = None

    # Vector by burst id from which a preemption leaves the burst's records as they are, because its
    # final or abort record had entered hm_eq's readout by then
    final_vectors: dict = None


@dataclass
class SymbolTrace:
    symbol: int
    ant_use: int
    exponents: list
    x_re: np.ndarray
    x_im: np.ndarray
    reliability: np.ndarray
    corrected_re: np.ndarray
    corrected_im: np.ndarray
    correction: track.Correction


@dataclass
class BurstTrace:
    """Everything the model computed for one candidate, by unit boundary."""

    candidate: detect.Candidate
    cfg: dict
    acq: acq.Result = None
    fine: fine.Estimate = None
    burst_id: int = None
    start: int = None
    freq: int = None
    kept: int = None
    cut_vector: int = None
    refused: bool = False
    done_vector: int = 0
    result_clock: int = None
    drops: list = None
    victim: "BurstTrace" = None
    victim_before: tuple = None
    chest: chest.Estimate = None
    symbols: list = field(default_factory=list)
    orders: list = field(default_factory=list)
    stored: bool = False
    live: list = field(default_factory=list)
    coherence_failed: bool = False
    cause: int = None
    sigma: int = 0
    replay_last: int = None

    @property
    def admitted(self):
        return self.burst_id is not None

    def end_vector(self):
        """Last useful vector of the last data symbol this burst keeps, moved by its landed shifts."""
        n_fft, cp = airif.fft_size(self.cfg), self.cfg["cp_len"]
        count = self.cfg["num_symbols"] if self.kept is None else self.kept
        return self.start + 2 * n_fft + (count + 2) * (n_fft + cp) - 1 + self.sigma

    def cut(self, kept, cause, vector):
        """Apply a cut at `vector` that keeps `kept` data symbols, if it keeps fewer than an earlier cut."""
        if kept < self.cfg["num_symbols"] and (self.kept is None or kept < self.kept):
            self.kept = kept
            self.cause = cause
            if self.cut_vector is None:
                self.cut_vector = vector


@dataclass
class ModelRecord:
    header: dict
    llr: np.ndarray
    trace: BurstTrace = None


@dataclass
class Run:
    records: list
    bursts: list
    false_alarms: list
    conditioned: tuple


def signed_time(value):
    """A time difference read as 24-bit two's complement."""
    value &= TIME_MASK
    return value - ((value & TIME_SIGN) << 1)


def last_sample_clock(vector, period, num_active):
    """Clock in which the last sample of `vector` is on smp_o, with vector v starting at clock v R."""
    return period * vector + num_active - 1


def config_at(configs, vector):
    current = configs[0][1]
    for first, cfg in configs:
        if first <= vector:
            current = cfg
    return current


def restarts(configs):
    """Detector restarts at every activation that changes a detection field."""
    out = [(0, True)]
    for (_, old), (first, new) in zip(configs, configs[1:]):
        if old["fft_log2"] != new["fft_log2"] or old["ant_mask"] != new["ant_mask"]:
            out.append((first, True))
        elif any(old[k] != new[k] for k in ("sample_period", "det_threshold", "det_plateau")):
            out.append((first, False))
    return out


def acquisition_clocks(n, window):
    """Clocks from the engine start to the result (Acquisition section, Timing)."""
    half = 1 << (n - 1)
    return (window // 4) * half + half + 5 * (n - 3) + 42


def coherence_cut_end(trace, period, n_act):
    """First clock with burst_active low after a failed coherence check, on an idle transform.

    The check fails on the burst's own CES frames, which the transform takes
    right after the admission when no other frame is waiting.
    """
    cfg = trace.cfg
    n = cfg["fft_log2"]
    n_fft = 1 << n
    beats = n_fft * n_act
    candidate = last_sample_clock(trace.candidate.time, period, n_act) + CUT_CANDIDATE_CLOCKS
    estimate = candidate + acquisition_clocks(n, cfg["acq_window"]) + n_fft // 2 - 1 + CUT_FINE_CLOCKS
    ces2_taken = estimate + CUT_REQUEST_CLOCKS + beats + 1
    last_bin = ces2_taken + CUT_BEAT_CLOCKS + beats - 1 + fft.latency(n_fft, n_act)
    return last_bin + n_fft + CUT_CHECK_CLOCKS + CUT_REPORT_CLOCKS + 1


def per_vector(configs, count, name):
    values = np.zeros(count, dtype=np.int64)
    for first, cfg in configs:
        values[first:] = airif.fft_size(cfg) if name == "size" else cfg[name]
    return values


def symbol_end(start, cfg, symbol):
    """Last useful vector of data symbol `symbol`, e(d) of the sequencer."""
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    return start + 2 * n_fft + (symbol + 3) * (n_fft + cp) - 1


def frame_first(start, cfg, m):
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    return start + 2 * n_fft + m * (n_fft + cp) + cp - 4


def landed_shift(trace, vector):
    """Shift sum that has landed on the frames of `trace` by `vector`, from its live frames of the last pass.

    A shift lands when its frame is the next to be requested, so the sum
    is that of the last frame whose time rule has let it start by then.
    """
    sigma = 0
    for frame in trace.live:
        if request_vector(frame.first_time, trace.cfg) > vector:
            break
        sigma = frame.shift
    return sigma


def request_vector(first, cfg):
    """Earliest vector at which the scheduler's time rule lets a frame start."""
    n_fft = airif.fft_size(cfg)
    n_act = len(airif.antennas(cfg))
    q = (256 * (n_fft - 1)) // cfg["sample_period"]
    return first + n_fft - 1 - (n_act * q) // 256


class Receiver:
    """Chains the unit models in transaction order over one stream from reset."""

    def __init__(self, options=None):
        self.options = options or Options()
        self.cut_ends = {}

    def front_end(self, re, im, configs, cut_ends=None, landed=None):
        """Candidates and acquisitions, iterating until the DC freeze intervals settle.

        `cut_ends` maps the candidate vector of a burst that the coherence
        check cuts to the clock at which burst_active falls for it, and
        `landed` maps it to the live frames and final shift sum of the
        burst from the last pass.
        """
        cut_ends = cut_ends or {}
        self.cut_ends = cut_ends
        landed = landed or {}
        preset = self.options.cuts or {}
        opts = self.options
        cfg0 = configs[0][1]
        antennas = airif.antennas(cfg0)
        if any(cfg["ant_mask"] != cfg0["ant_mask"] or cfg["sample_period"] != cfg0["sample_period"] for _, cfg in configs):
            raise NotImplementedError("the model runs one antenna mask and sample period per stream")
        period = cfg0["sample_period"]
        x_re = [np.asarray(re[a], dtype=np.int64) for a in antennas]
        x_im = [np.asarray(im[a], dtype=np.int64) for a in antennas]
        count = len(x_re[0])
        sizes = per_vector(configs, count, "size")
        thresholds = per_vector(configs, count, "det_threshold")
        plateaus = per_vector(configs, count, "det_plateau")

        traces = []
        self.started = []
        intervals = []
        handled = -1
        initial = None if opts.dc_state is None else [opts.dc_state[a] for a in antennas]
        late = opts.substituted or {}
        self.substituted = [ingress.substitution(count, late.get(a, ())) for a in antennas]
        conditioner = ingress.Conditioner(x_re, x_im, period, initial, self.substituted)
        self.conditioner = conditioner
        changed = 0
        while True:
            y_re, y_im = conditioner.run(intervals, changed)
            corr = self._correlate(y_re, y_im, configs, count)
            candidates, alarms = detect.plateau(corr, sizes, thresholds, plateaus)
            pending = [c for c in candidates if c.time > handled]
            if not pending or not opts.enabled:
                break
            candidate = pending[0]
            handled = candidate.time
            cfg = config_at(configs, candidate.time)

            # A newer candidate replaces one still in acquisition or fine estimation
            changed_at = None
            if traces and traces[-1].done_vector > candidate.time:
                superseded = traces.pop()
                superseded.burst_id = None
                if superseded.victim is not None:
                    victim = superseded.victim
                    victim.kept, victim.cause, victim.replay_last, victim.cut_vector = superseded.victim_before
                begin, _ = intervals.pop()
                changed_at = last_sample_clock(candidate.time, period, len(antennas)) + opts.freeze_lag
                intervals.append((begin, changed_at))

            trace = self._acquire(candidate, cfg, y_re, y_im, antennas, count)
            traces.append(trace)
            self.started = [t for t in self.started if t.candidate.time < candidate.time] + [trace]
            begin = last_sample_clock(candidate.time, period, len(antennas)) + opts.freeze_lag
            if trace.admitted:
                self._preempt(traces)
            if trace.admitted:
                trace.live, trace.sigma = landed.get(candidate.time, ([], 0))

                # Take a cut that the test placed, which the model cannot time
                last_active = trace.end_vector()
                if trace.burst_id in preset:
                    kept, cause, last_active = preset[trace.burst_id]
                    trace.cut(kept, cause, last_active)
                end = last_sample_clock(last_active, period, len(antennas)) + opts.release_lag
                end = min(end, cut_ends.get(candidate.time, end))
            elif trace.result_clock is not None:
                end = trace.result_clock + opts.idle_lag
            else:
                end = last_sample_clock(trace.done_vector, period, len(antennas)) + opts.idle_lag
            intervals.append((begin, end))
            changed = min(changed_at, begin) if traces and changed_at is not None else begin
        self.intervals = intervals
        return traces, alarms, (y_re, y_im), antennas, intervals

    def _correlate(self, y_re, y_im, configs, count):
        bounds = restarts(configs)
        sizes = sorted({airif.fft_size(cfg) for _, cfg in configs})
        if len(sizes) == 1:
            return detect.correlate(y_re, y_im, sizes[0], bounds)
        m16 = np.zeros(count, dtype=np.int64)
        peak = np.zeros(count, dtype=np.int64)
        valid = np.zeros(count, dtype=bool)
        gate = np.zeros(count, dtype=np.int64)
        edges = [b for b, _ in bounds] + [count]
        fill = 0
        for (first, refill), end in zip(bounds, edges[1:]):
            n_fft = airif.fft_size(config_at(configs, first))
            fill = first if refill else fill
            part = detect.correlate(y_re, y_im, n_fft, [(first, refill)], fill)
            m16[first:end], peak[first:end], valid[first:end] = part.m16[first:end], part.peak[first:end], part.valid[first:end]
            gate[first:end] = part.gate[first:end]
        return detect.Correlation(m16, peak, valid, gate)

    def _acquire(self, candidate, cfg, y_re, y_im, antennas, count):
        """Acquisition and fine estimate of one candidate; admits the burst when both pass."""
        opts = self.options
        trace = BurstTrace(candidate=candidate, cfg=cfg)
        n = cfg["fft_log2"]
        n_fft = 1 << n
        window = cfg["acq_window"]
        period = cfg["sample_period"]
        c0 = candidate.coarse_start
        v_re = np.array([acq.capture(v) for v in y_re])
        v_im = np.array([acq.capture(v) for v in y_im])
        newest = c0 + 2 * n_fft + window // 2 - 2
        engine_start = max(newest + 1, candidate.time + 1)
        result_vector = engine_start + -(-acq.engine_clocks(n, window) // period)

        # Time the result of a missing lock in clocks, from the candidate or the newest write
        n_act = len(antennas)
        start_clock = max(last_sample_clock(candidate.time, period, n_act) + CUT_CANDIDATE_CLOCKS,
                          last_sample_clock(newest, period, n_act) + 1)
        result_clock = start_clock + acquisition_clocks(n, window)
        if newest >= count:
            trace.acq = acq.Result(False, c0, 0, 0)
            trace.done_vector = result_vector
            trace.result_clock = result_clock
            return trace
        trace.acq = acq.acquire(v_re, v_im, c0, n, window, opts.lock_threshold)
        trace.done_vector = result_vector
        if not trace.acq.locked:
            trace.result_clock = result_clock
            return trace
        r_re, r_im, l_re, l_im = acq.pairs(v_re, v_im, trace.acq.start, n)
        trace.fine = fine.estimate(r_re, r_im, l_re, l_im, trace.acq.coarse_offset, n)
        trace.done_vector = result_vector + -(-(PAIR_LEAD_CLOCKS + n_fft // 2 + fine.K_FINE) // period)
        if trace.fine.in_range:
            trace.start = trace.acq.start
            trace.freq = trace.fine.freq
            trace.burst_id = 0
        return trace

    def _preempt(self, traces):
        """Number the new burst and cut the one it preempts, also after an earlier cut that kept more.

        The lock guard refuses the new lock instead (Receiver._lock_refused).
        A record that the coherence check has cut before the lock keeps no
        symbol, so the lock neither cuts it nor meets the guard.
        """
        new = traces[-1]
        admitted = [t for t in traces[:-1] if t.admitted]
        old = admitted[-1] if admitted else None
        if old is not None and self._coherence_cut_before(old, new):
            old = None
        if old is not None:
            count = old.cfg["num_symbols"]
            sigma = landed_shift(old, new.done_vector)
            if self._lock_refused(old, new, sigma):
                new.burst_id = None
                new.refused = True
                return
            keep = 0
            while keep < count and symbol_end(old.start, old.cfg, keep) + sigma - new.start < 0:
                keep += 1
            final = (self.options.final_vectors or {}).get(old.burst_id)
            if final is not None and final <= new.done_vector:
                old = None
        new.burst_id = (admitted[-1].burst_id + 1) & ID_MASK if admitted else 0
        if old is None:
            return
        before = (old.kept, old.cause, old.replay_last, old.cut_vector)
        old.cut(keep, CAUSE_PREEMPTION, new.done_vector)
        if (old.kept, old.cause) != before[:2]:
            new.victim = old
            new.victim_before = before

            # Keep the last replayed frame of a live pass that ended before the lock
            previous = count if before[0] is None else before[0]
            if previous and new.done_vector > symbol_end(old.start, old.cfg, previous - 1) + old.sigma:
                old.replay_last = replay.TRAINING_FRAMES + previous - 1

    def _coherence_cut_before(self, old, new):
        """Whether the coherence cut that the last pass found for `old` came before the lock of `new`."""
        if old.candidate is None or old.candidate.time not in self.cut_ends:
            return False
        end = self.cut_ends[old.candidate.time]
        n_act = len(airif.antennas(old.cfg))
        return end - 1 < last_sample_clock(new.done_vector, old.cfg["sample_period"], n_act)

    @staticmethod
    def _lock_refused(old, new, sigma):
        """Lock guard of the sequencer for the lock of `new` against the record of `old`, open or closed.

        The lock is refused when the record has not been cut before it,
        s_new + N is before the shifted end of the record's last symbol,
        s_new is 5N/2 or more after the record, the guard of a closed record
        has not lapsed, and the candidate of the lock has less than half of
        the detector peak metric of the record's candidate. For an open
        record these conditions are those of a lock whose cut search would
        cut it outside the last N vectors of its last symbol. The model has
        no close time and lets the guard lapse at e(S) + 4N + sigma also for
        a record that is still open. A replay abort is applied after the
        front end, so a record that only a replay abort cut counts as not
        cut. A trace built without a detector candidate has no metric to
        compare and is never refused.
        """
        count = old.cfg["num_symbols"]
        n_fft = airif.fft_size(old.cfg)
        if old.candidate is None or new.candidate is None:
            return False
        if old.cut_vector is not None and old.cut_vector < new.done_vector:
            return False
        if signed_time(new.start + n_fft - (symbol_end(old.start, old.cfg, count - 1) + sigma)) >= 0:
            return False
        if symbol_end(old.start, old.cfg, count) + sigma + 4 * n_fft < new.done_vector:
            return False
        weak = 2 * new.candidate.peak_metric < old.candidate.peak_metric
        return signed_time(new.start - old.start) >= 5 * n_fft // 2 and weak

    def run_stream(self, re, im, configs):
        """Records of every admitted burst for ADC codes `re`, `im` (one array per build antenna).

        `configs` is the configuration, or a list of (first vector, configuration)
        activations in time order starting at vector 0.
        """
        if isinstance(configs, dict):
            configs = [(0, configs)]

        # Run again with the DC released at every coherence cut and the activity moved by the
        # landed shifts, which the back end finds
        cut_ends = {}
        landed = {}
        while True:
            traces, alarms, conditioned, antennas, intervals = self.front_end(re, im, configs, cut_ends, landed)
            y_re, y_im = conditioned
            records = []
            store = replay.Store(self.options.num_antennas, self.options.replay_decisions)
            drops = self.drops(re, im, antennas)
            for trace in traces:
                if not trace.admitted:
                    continue
                trace.stored = store.admit(trace)
                trace.drops = drops[id(trace)]
                if trace.stored:
                    self._abort_replay(trace)
                burst_records = self.back_end(trace, y_re, y_im, antennas)

                # Replace the live pass of a stored burst with its replay
                if trace.stored:
                    burst_records = self.back_end(trace, y_re, y_im, antennas, replay_of=trace.live)
                records.extend(burst_records)
            period = configs[0][1]["sample_period"]
            found = {t.candidate.time: coherence_cut_end(t, period, len(antennas)) for t in traces if t.coherence_failed}
            shifts = {t.candidate.time: (t.live, t.live[-1].shift if t.live else 0) for t in traces if t.admitted}
            if found == cut_ends and self._same_shifts(shifts, landed):
                return Run(records, traces, alarms, conditioned)
            cut_ends = found
            landed = shifts

    def _abort_replay(self, trace):
        """Fix the last live frame L of a stored burst, then apply its replay abort.

        The abort comes after the live pass, so L stays where the live cuts
        left it. A preemption that keeps fewer symbols than the abort has
        cut the burst again after it, and every other cut gives way to the
        abort (Control unit section, Burst end and cuts).
        """
        count = trace.cfg["num_symbols"] if trace.kept is None else trace.kept
        if trace.replay_last is None:
            trace.replay_last = replay.TRAINING_FRAMES + count - 1
        abort = (self.options.replay_aborts or {}).get(trace.burst_id)
        if abort is not None and (trace.kept is None or abort <= trace.kept):
            trace.kept = abort
            trace.cause = CAUSE_REPLAY_TIMEOUT

    @staticmethod
    def _same_shifts(found, landed):
        def moved(table):
            return {time: [frame.shift for frame in live] for time, (live, _) in table.items() if any(f.shift for f in live)}

        return moved(found) == moved(landed)

    def drops(self, re, im, antennas):
        """Drop vector of every active antenna for every admitted burst, keyed by the trace's id.

        Every candidate that the sequencer takes starts a burst for the drop
        rules at the clock in which its first sample is frozen.
        """
        opts = self.options
        cfg0 = self.started[0].cfg if self.started else None
        if cfg0 is None:
            return {}
        period = cfg0["sample_period"]
        n_act = len(antennas)
        starts, decisions = [], {}
        for index, trace in enumerate(self.started):
            begin = last_sample_clock(trace.candidate.time, period, n_act) + opts.freeze_lag
            starts.append((begin, airif.fft_size(trace.cfg) + trace.cfg["cp_len"], trace.admitted))
            decisions[index] = trace.done_vector
        activities = []
        for begin, end in sorted(self.intervals):
            if activities and begin <= activities[-1][1]:
                activities[-1] = (activities[-1][0], max(activities[-1][1], end))
            else:
                activities.append((begin, end))
        found = ingress.burst_drops(
            [np.asarray(re[a], dtype=np.int64) for a in antennas], [np.asarray(im[a], dtype=np.int64) for a in antennas],
            self.substituted, period, opts.clip_limit, starts, activities, decisions,
        )
        return {id(trace): found[index] for index, trace in enumerate(self.started) if trace.admitted}

    def combining_set(self, trace, first, antennas):
        """Antennas that the frame reading vectors `first` to `first` + N - 1 combines, taken at its last vector.

        When every antenna would leave, the frame keeps the set it was
        requested with. The model takes that set from the same drop
        vectors, against the request vector that the test measured or the
        time rule gives. A frame with no antenna left at its request would
        carry an empty set, and the model declines it.
        """
        last = first + airif.fft_size(trace.cfg) - 1
        use = [a for i, a in enumerate(antennas) if trace.drops[i] is None or trace.drops[i] > last]
        if use:
            return use
        request = request_vector(first, trace.cfg)
        if self.options.request_vectors is not None:
            request = self.options.request_vectors.get(first, request)
        use = [a for i, a in enumerate(antennas) if trace.drops[i] is None or trace.drops[i] >= request]
        if not use:
            raise NotImplementedError(f"every antenna has left before the request of the frame at vector {first}")
        return use

    def frame(self, trace, m, y_re, y_im, antennas, context, shift=0, word=None):
        """Derotated FFT bins (build antennas x N, natural order), exponents and ant_use of frame m.

        `shift` moves the window by whole samples. The frame's first_time and word are kept in `self.placed`.
        """
        cfg = trace.cfg
        n_fft = airif.fft_size(cfg)
        first = frame_first(trace.start, cfg, m) + shift
        use = self.combining_set(trace, first, antennas)
        positions = [antennas.index(a) for a in use]
        mask = sum(1 << a for a in use)
        count = len(y_re[0])
        vectors = np.arange(first, first + n_fft)
        inside = vectors < count
        beats_re = np.zeros((n_fft, len(use)), dtype=np.int64)
        beats_im = np.zeros((n_fft, len(use)), dtype=np.int64)
        for column, p in enumerate(positions):
            beats_re[inside, column] = y_re[p][vectors[inside]]
            beats_im[inside, column] = y_im[p][vectors[inside]]
        word = trace.freq if word is None else word
        start, freq = context.frame(m == 0, trace.burst_id, word, first, m - 2 if m >= 2 else None)
        self.placed = (first, freq)
        d_re, d_im = nco.derotate(beats_re.reshape(-1), beats_im.reshape(-1), len(use), start, freq)
        d_re = d_re.reshape(n_fft, len(use))
        d_im = d_im.reshape(n_fft, len(use))
        num = self.options.num_antennas
        bins_re = np.zeros((num, n_fft), dtype=np.int64)
        bins_im = np.zeros((num, n_fft), dtype=np.int64)
        exponents = [0] * num
        for column, a in enumerate(use):
            x_re, x_im, order, e = fft.fft_frame(d_re[:, column], d_im[:, column])
            bins_re[a, order] = x_re
            bins_im[a, order] = x_im
            exponents[a] = e
        return bins_re, bins_im, exponents, mask

    def back_end(self, trace, y_re, y_im, antennas, replay_of=None):
        """Records of one admitted burst, with an abort record after a cut.

        `replay_of` holds the live frames of a stored burst, whose replay then
        runs with the final word at the live frames' positions.
        """
        cfg = trace.cfg
        n_fft = airif.fft_size(cfg)
        num = self.options.num_antennas
        context = nco.Context()
        count = cfg["num_symbols"] if trace.kept is None else trace.kept
        frames = count
        word = None
        if replay_of is None:
            trace.live = []

            # Run the live pass of a stored burst to its last replayed frame
            if trace.stored and trace.replay_last is not None:
                frames = max(count, trace.replay_last - replay.TRAINING_FRAMES + 1)
        elif count:
            last = count + 1 if trace.replay_last is None else trace.replay_last
            word = replay.final_word(replay_of, last)
            trace.symbols = []
        else:
            # Drop the entry of a burst cut with none valid, so only its abort record leaves
            return self.back_end(trace, y_re, y_im, antennas)[-1:]
        ces = []
        for m in range(replay.TRAINING_FRAMES):
            ces.append(self.frame(trace, m, y_re, y_im, antennas, context, 0, word))
            if replay_of is None:
                trace.live.append(replay.LiveFrame(m, *self.placed, 0))
        ces1, ces2 = ces
        bank = chest.estimate(ces1, ces2, cfg, num)
        trace.chest = bank

        # Cut a live burst whose estimate has lost its adjacent-bin coherence, before any record
        if replay_of is None and self.options.coherence_check and trace.kept is None and chest.coherence_fails(*bank.coherence):
            trace.kept = 0
            trace.cause = CAUSE_COHERENCE
            trace.coherence_failed = True
            count = 0
            frames = 0
        weights = [eq.weight(int(code)) for code in bank.noise_code]
        data, lower, upper = eq.occupied_index(cfg)
        bins = airif.occupied(cfg) % n_fft
        subcarriers = airif.data_subcarriers(cfg)
        records = []
        tracker = track.TrackContext(replay=int(replay_of is not None))
        shifts = {}
        for d in range(frames):
            shift = sum(step for landing, step in shifts.items() if landing <= d)
            if replay_of is not None:
                shift = replay_of[d + 2].shift
            y_bins_re, y_bins_im, exponents, mask = self.frame(trace, d + 2, y_re, y_im, antennas, context, shift, word)
            if replay_of is None:
                trace.live.append(replay.LiveFrame(d + 2, *self.placed, shift))
            use = [a for a in range(num) if (mask >> a) & 1]
            z_re, z_im, dd = eq.combine(
                y_bins_re[:, bins], y_bins_im[:, bins], exponents, bank.h_re, bank.h_im, bank.exponent, weights, use
            )
            x_re, x_im, rel = eq.divide(z_re, z_im, dd)
            first, freq = self.placed
            if self.options.track_loop:
                tracked = tracker.frame(cfg, trace.burst_id, d, freq, first, x_re[lower], x_im[lower], x_re[upper], x_im[upper])
            else:
                tracked = track.FrameResult(track.correction(x_re[lower], x_im[lower], x_re[upper], x_im[upper], d))
            corr = tracked.correction
            if tracked.update is not None:
                context.update(trace.burst_id, tracked.update[2], tracked.update[1])
            if tracked.shift is not None:
                shifts[tracked.shift[1]] = shifts.get(tracked.shift[1], 0) + (1 if tracked.shift[2] else -1)
            if replay_of is None:
                trace.orders.append((d, tracked.update, tracked.shift))
            if d >= count:
                continue
            out_re, out_im = eq.correct(x_re[data], x_im[data], corr.cpe_cos, corr.cpe_sin, corr.slope, subcarriers)
            llr = demap.llr(out_re, out_im, rel[data], cfg["modulation"])
            trace.symbols.append(SymbolTrace(d, mask, exponents, x_re, x_im, rel, out_re, out_im, corr))
            header = {
                "burst_id": trace.burst_id,
                "symbol": d,
                "tag": cfg["tag"],
                "snr": corr.snr,
                "first": int(d == 0),
                "last": int(d == cfg["num_symbols"] - 1),
                "abort": 0,
                "fallback": int(cfg["block_mode"] and not trace.stored),
                "ant_drop": int(mask != cfg["ant_mask"]),
                "none_valid": 0,
            }
            records.append(ModelRecord(header, llr, trace))
        if trace.kept is not None:
            header = {
                "burst_id": trace.burst_id,
                "symbol": max(count - 1, 0),
                "tag": cfg["tag"],
                "snr": 0,
                "first": int(count == 0),
                "last": 1,
                "abort": 1,
                "fallback": int(cfg["block_mode"] and not trace.stored),
                "ant_drop": 0,
                "none_valid": int(count == 0),
            }
            records.append(ModelRecord(header, np.zeros((0, airif.BITS_PER_SYMBOL[cfg["modulation"]]), dtype=np.int64), trace))
        return records


def run_stream(re, im, configs, options=None):
    """Records (header fields and LLR arrays) for one stream of ADC codes from reset."""
    return Receiver(options).run_stream(re, im, configs)
