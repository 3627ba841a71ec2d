"""Float64 reference receiver."""

from dataclasses import dataclass, field

import numpy as np

from . import airif


def crb(n_fft, snr_db, num_antennas=1):
    """Cramer-Rao bound on the offset, in squared subcarrier spacings, for one block of N samples."""
    snr = 10.0 ** (snr_db / 10.0)
    return 3.0 * n_fft / (2.0 * np.pi**2 * snr * (n_fft**2 - 1)) / num_antennas


# Detection


def delay_metric(rx, n_fft):
    """Normalized lag-N correlation |P(d)| / R(d) summed over antennas, d the window start."""
    count = len(rx[0]) - 2 * n_fft + 1
    corr = np.zeros(count, dtype=complex)
    energy = np.zeros(count)
    for x in rx:
        product = x[n_fft:] * np.conj(x[:-n_fft])
        power = np.abs(x[n_fft:]) ** 2
        c = np.concatenate([[0], np.cumsum(product)])
        e = np.concatenate([[0], np.cumsum(power)])
        corr += c[n_fft : n_fft + count] - c[:count]
        energy += e[n_fft : n_fft + count] - e[:count]
    return np.abs(corr) / np.maximum(energy, 1e-30)


def coarse_start(rx, n_fft, threshold=0.5):
    """Start of the first window whose metric peaks above `threshold`, or None."""
    metric = delay_metric(rx, n_fft)
    above = np.nonzero(metric > threshold)[0]
    if len(above) == 0:
        return None
    first = above[0]
    region = metric[first : first + n_fft]
    return int(first + np.argmax(region))


# Acquisition


def pair_products(rx, start, n_fft):
    """p(i) = sum_a r(h + N/2 + i) r*(h + N/2 - 1 - i) for i = 0 .. N/2-1."""
    half = n_fft // 2
    i = np.arange(half)
    total = np.zeros(half, dtype=complex)
    for x in rx:
        total += x[start + half + i] * np.conj(x[start + half - 1 - i])
    return total


def acquire(rx, coarse, n_fft, window):
    """Best (start, grid offset, normalized peak) over W hypotheses and the half-subcarrier grid."""
    best = (None, 0.0, -1.0)
    for start in range(coarse - window // 2, coarse + window // 2):
        p = pair_products(rx, start, n_fft)
        spectrum = np.abs(np.fft.fft(p, n_fft)) ** 2
        energy = np.sum(np.abs(p)) ** 2
        m = int(np.argmax(spectrum))
        peak = spectrum[m] / max(energy, 1e-30)
        if peak > best[2]:
            grid = (m if m < n_fft // 2 else m - n_fft) / 2.0
            best = (start, grid, peak)
    return best


def fine_offset(rx, start, grid, n_fft):
    """Lag- and energy-weighted phase slope of the pair products around the grid offset."""
    p = pair_products(rx, start, n_fft)
    distance = 2 * np.arange(len(p)) + 1
    theta = np.angle(p * np.exp(-2j * np.pi * grid * distance / n_fft))
    weight = np.abs(p) * distance
    slope = np.sum(weight * theta) / np.sum(weight * distance)
    return grid + slope * n_fft / (2 * np.pi)


# Channel estimate and equalization


def smooth(values, span, ramp=None):
    """Moving average over `span` subcarriers, truncated at the band edges, taken with `ramp` removed."""
    if span <= 1:
        return values
    ramp = np.ones(len(values)) if ramp is None else ramp
    kernel = np.ones(span)
    total = np.convolve(values / ramp, kernel, mode="same")
    count = np.convolve(np.ones(len(values)), kernel, mode="same")
    return total / count * ramp


@dataclass
class SymbolResult:
    symbol: int
    points: np.ndarray
    reliability: np.ndarray
    llr: np.ndarray
    cpe: float
    freq: float


@dataclass
class BurstResult:
    start: int
    coarse: int
    grid: float
    epsilon: float
    peak: float
    noise_var: np.ndarray = None
    symbols: list = field(default_factory=list)
    commanded: list = field(default_factory=list)


class Receiver:
    """Ideal receiver: same algorithms as the design, no quantization."""

    def __init__(self, cfg, advance=4, track=True, use_slope=False, detect_threshold=0.5, landing=None, loop=None, spec=False):
        self.cfg = cfg
        self.landing = landing
        self.loop = loop or mean_difference
        self.spec = spec
        self.n_fft = airif.fft_size(cfg)
        self.cp = cfg["cp_len"]
        self.advance = advance
        self.track = track
        self.use_slope = use_slope
        self.detect_threshold = detect_threshold
        occ = airif.occupied(cfg)
        self.occ = occ
        self.bins = occ % self.n_fft
        self.index = {k: i for i, k in enumerate(occ)}
        self.data = np.array([self.index[k] for k in airif.data_subcarriers(cfg)])
        pairs = airif.pilot_subcarriers(cfg)
        self.pilot_lower = np.array([self.index[a] for a, _ in pairs])
        self.pilot_upper = np.array([self.index[b] for _, b in pairs])
        self.pilot_k = np.array([a + 0.5 for a, _ in pairs])

    def _fft(self, rx, first, freq, phase):
        """FFT of N derotated samples per antenna starting at `first`."""
        t = np.arange(self.n_fft)
        rotation = np.exp(-1j * (phase + 2 * np.pi * freq * t / self.n_fft))
        return np.array([np.fft.fft(x[first : first + self.n_fft] * rotation)[self.bins] for x in rx])

    def run(self, rx, start=None, epsilon=None, coarse=None):
        """Receive the burst in `rx`; timing and offset are estimated unless given.

        A `coarse` start replaces the detector and leaves acquisition and the fine estimate to run.
        """
        n_fft, cp = self.n_fft, self.cp
        if coarse is None:
            coarse = coarse_start(rx, n_fft, self.detect_threshold) if start is None else start
        if coarse is None:
            return None
        if start is None:
            start, grid, peak = acquire(rx, coarse, n_fft, self.cfg["acq_window"])
        else:
            grid, peak = 0.0, 1.0
        if epsilon is None:
            epsilon = fine_offset(rx, start, grid, n_fft)
        result = BurstResult(start=start, coarse=coarse, grid=grid, epsilon=epsilon, peak=peak)

        # Derotate with a phase that is continuous across frequency updates
        freq = epsilon
        phase = 0.0
        cursor = start + 2 * n_fft

        def frame(symbol_start):
            nonlocal phase, cursor
            first = symbol_start + cp - self.advance
            phase += 2 * np.pi * freq * (first - cursor) / n_fft
            cursor = first
            y = self._fft(rx, first, freq, phase)
            return y

        # Estimate the channel from both CES symbols
        ces = airif.ces_values(self.cfg)
        y1 = frame(start + 2 * n_fft)
        y2 = frame(start + 2 * n_fft + (n_fft + cp))
        rotation = np.angle(np.sum(y2 * np.conj(y1)))
        y2 = y2 * np.exp(-1j * rotation)
        advance_ramp = np.exp(-2j * np.pi * self.advance * airif.occupied(self.cfg) / n_fft)
        chan = smooth_rows((y1 + y2) / 2 / ces, self.cfg["smooth_span"], advance_ramp)
        count = y1.shape[1]
        noise = np.sum(np.abs(y1 - y2) ** 2, axis=1) / (2 * count) * count / (count - 1)
        result.noise_var = noise

        # Combine, track and demap every data symbol
        weight = np.sum(np.abs(chan) ** 2 / noise[:, None], axis=0)
        result.weight = weight
        polarity = airif.pilot_polarity(self.cfg["num_symbols"])
        period = self.cfg["track_period"]
        history = []
        pending = {}
        slopes = []
        loop = OffsetLoop(epsilon, n_fft, cp)
        slope_filter = SlopeFilter()
        for d in range(self.cfg["num_symbols"]):
            # Land an update at its own data frame, or at once without a landing delay
            if d in pending:
                freq = freq + pending.pop(d) if self.spec else pending.pop(d)
            symbol_start = start + 2 * n_fft + (d + 2) * (n_fft + cp)
            used_freq = freq
            y = frame(symbol_start)
            z = np.sum(np.conj(chan) * y / noise[:, None], axis=0) / weight
            lower, upper = z[self.pilot_lower], z[self.pilot_upper]
            pilots = polarity[d] * (lower - upper) / 2
            if self.spec:
                # Refer every pair to the ramp the filter predicts, so the common phase is taken at DC
                predicted = slope_filter.prediction()
                pilots = pilots * np.exp(-2j * np.pi * predicted * self.pilot_k)
            cpe = np.angle(np.sum(pilots))
            pair = np.clip(np.real((lower + upper) / (lower - upper)), -1.0, 1.0)
            z = z * np.exp(-1j * cpe)
            if self.spec:
                slope = slope_filter.step(predicted + pair_slope(pilots, cpe, self.pilot_k))
                z = z * np.exp(-2j * np.pi * slope * self.occ)
            elif self.use_slope:
                phases = np.angle(pilots * np.exp(-1j * cpe))
                slopes.append(np.polyfit(self.pilot_k, phases, 1)[0])
                if len(slopes) >= 2:
                    fit = np.polyfit(np.arange(len(slopes)), slopes, 1)
                    slope = np.polyval(fit, len(slopes) - 1)
                else:
                    slope = slopes[-1]
                z = z * np.exp(-1j * slope * self.occ)
            history.append(Measure(cpe=cpe, freq=used_freq, pair=float(np.mean(pair)), pairs=len(pair)))

            # Close the estimation period and schedule its update
            if self.track and self.spec and (d + 1) % period == 0:
                delta = loop.update(history[d + 1 - period : d + 1])
                result.commanded.append((d, loop.commanded))
                if d + self.landing < self.cfg["num_symbols"]:
                    pending[d + self.landing] = pending.get(d + self.landing, 0.0) + delta
            elif self.track and (d + 1) % period == 0:
                estimate = self.loop(history[d + 1 - period : d + 1], n_fft, cp)
                if self.landing is None:
                    freq = estimate
                elif d + self.landing < self.cfg["num_symbols"]:
                    pending[d + self.landing] = estimate
            points = z[self.data]
            rel = weight[self.data]
            llr = max_log_llr(points, rel, self.cfg["modulation"])
            result.symbols.append(SymbolResult(symbol=d, points=points, reliability=rel, llr=llr, cpe=cpe, freq=used_freq))
        return result


@dataclass
class Measure:
    """What the tracker keeps of one data symbol."""

    cpe: float
    freq: float
    pair: float
    pairs: int = 1


class OffsetLoop:
    """Residual-offset loop of the pilot tracker in float, offsets in subcarriers."""

    def __init__(self, freq, n_fft, cp):
        self.commanded = freq
        self.n_fft = n_fft
        self.length = n_fft + cp

    def update(self, measures):
        """Delta of the frequency word that one estimation period sends."""
        n_fft, length = self.n_fft, self.length
        reference = measures[0].freq
        total = 0.0
        for prev, this in zip(measures, measures[1:]):
            rotation = (
                this.cpe - prev.cpe
                + np.pi * (this.freq - prev.freq) * (n_fft - 1) / n_fft
                + 2 * np.pi * (prev.freq - reference) * length / n_fft
            )
            total += np.angle(np.exp(1j * rotation))
        nu_theta = total / ((len(measures) - 1) * length) * n_fft / (2 * np.pi)
        nu_pair = -sum(m.pair * m.pairs for m in measures) / sum(m.pairs for m in measures)
        branch = n_fft / length
        k = int(np.clip(np.floor((nu_pair - nu_theta) / branch + 0.5), -2, 2))
        estimate = reference + nu_theta + k * branch
        delta = (estimate - self.commanded) / 2
        self.commanded += delta
        return delta


class SlopeFilter:
    """Alpha-beta line fit of the pair-phase slope, applied in the first two frames and then while it stands out
    from the noise and a small bias."""

    def __init__(self):
        self.state = 0.0
        self.growth = 0.0
        self.noise = 0.0
        self.gate = False
        self.frames = 0

    def prediction(self):
        """Slope that the next frame is expected to show, whatever the gate."""
        return self.state + self.growth

    def step(self, measured):
        self.frames = min(self.frames + 1, 64)
        h = self.frames
        predicted = self.state + self.growth
        error = measured - predicted
        self.state = predicted + 2 * (2 * h + 1) / ((h + 1) * (h + 2)) * error
        self.growth = self.growth + 6 / ((h + 1) * (h + 2)) * error
        if h >= 2:
            self.noise += (abs(error) - self.noise) / (h - 1)
        slope = self.state if self.gate or h <= 2 else 0.0
        spread = 2.5 * np.sqrt(np.pi / 2) * self.noise * np.sqrt(2 * (2 * h + 1) / ((h + 1) * (h + 2)) + 0.25)
        self.gate = h >= 2 and abs(self.state) >= spread
        return slope


def pair_slope(pilots, cpe, centres):
    """Least-squares slope of the pair phases about the common phase, in turns per subcarrier."""
    phases = np.angle(pilots * np.exp(-1j * cpe)) / (2 * np.pi)
    if len(phases) < 2:
        return 0.0
    return float(np.polyfit(centres, phases, 1)[0])


def mean_difference(measures, n_fft, cp):
    """Full offset from the mean of the period's phase differences, each referred to its own word."""
    estimates = []
    for first, second in zip(measures, measures[1:]):
        step = np.angle(np.exp(1j * (second.cpe - first.cpe)))
        estimates.append(first.freq + step * n_fft / (2 * np.pi * (n_fft + cp)))
    return float(np.mean(estimates))


def smooth_rows(values, span, ramp=None):
    return np.array([smooth(row, span, ramp) for row in values])


def max_log_llr(points, reliability, modulation):
    """Max-log LLRs per bit, positive for a zero bit, scaled by the reliability."""
    b = airif.BITS_PER_SYMBOL[modulation]
    if modulation == airif.BPSK:
        return (4.0 * points.real * reliability)[:, None]
    m = b // 2
    amplitude, bits = airif.axis_levels(m)
    amplitude = amplitude * airif.SCALE[modulation]
    out = []
    for axis in (points.real, points.imag):
        distance = (axis[:, None] - amplitude[None, :]) ** 2
        for j in range(m):
            zero = np.min(np.where(bits[None, :, j] == 0, distance, np.inf), axis=1)
            one = np.min(np.where(bits[None, :, j] == 1, distance, np.inf), axis=1)
            out.append((one - zero) * reliability)
    return np.stack(out, axis=1)


def evm_db(results, burst):
    """Mean EVM in dB of the equalized data points against the transmitted ones."""
    error = 0.0
    power = 0.0
    for sym in results.symbols:
        ref = burst.points[sym.symbol]
        error += np.sum(np.abs(sym.points - ref) ** 2)
        power += np.sum(np.abs(ref) ** 2)
    return 10 * np.log10(error / power)


def hard_bits(llr):
    return (llr < 0).astype(np.int64).reshape(-1)
