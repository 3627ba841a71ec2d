"""Air interface and burst transmitter."""

from dataclasses import dataclass, field

import numpy as np

# Modulation codes of hm_mod_e and their bits per subcarrier
BPSK, QPSK, QAM16, QAM64, QAM256 = range(5)
BITS_PER_SYMBOL = {BPSK: 1, QPSK: 2, QAM16: 4, QAM64: 6, QAM256: 8}
MODULATION_NAMES = {BPSK: "BPSK", QPSK: "QPSK", QAM16: "16-QAM", QAM64: "64-QAM", QAM256: "256-QAM"}

MAX_PILOT_PAIRS = 16


def prbs(count):
    """Return `count` outputs of the 7-bit generator started from all ones."""
    state = 0x7F
    out = np.zeros(count, dtype=np.int64)
    for i in range(count):
        bit = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | bit) & 0x7F
        out[i] = bit
    return out


def make_config(**fields):
    """Burst configuration with the fields of hm_cfg_t, defaults for the first test setup."""
    cfg = {
        "tag": 1,
        "fft_log2": 9,
        "cp_len": 64,
        "sample_period": 4,
        "ant_mask": 0xF,
        "occ_half": 200,
        "pilot_bin": [-176, -126, -76, -26, 24, 74, 124, 174],
        "modulation": QAM64,
        "num_symbols": 8,
        "track_period": 4,
        "block_mode": 0,
        "smooth_span": 3,
        "acq_window": 16,
        "det_threshold": 0x4000,
        "det_plateau": 16,
    }
    cfg.update(fields)
    cfg["pilot_pairs"] = len(cfg["pilot_bin"])
    return cfg


def fft_size(cfg):
    return 1 << cfg["fft_log2"]


def antennas(cfg):
    """Active antenna indices in ascending order."""
    return [a for a in range(4) if (cfg["ant_mask"] >> a) & 1]


def occupied(cfg):
    """Occupied subcarriers from -H to H, DC skipped."""
    half = cfg["occ_half"]
    return np.array([k for k in range(-half, half + 1) if k != 0], dtype=np.int64)


def pilot_subcarriers(cfg):
    """Pilot subcarriers (lower, upper) of every pair."""
    return [(k, k + 1) for k in cfg["pilot_bin"]]


def data_subcarriers(cfg):
    """Data subcarriers in ascending order, the LLR beat order of a record."""
    pilots = {k for pair in pilot_subcarriers(cfg) for k in pair}
    return np.array([k for k in occupied(cfg) if k not in pilots], dtype=np.int64)


def check_pilot_map(cfg):
    """Return None for a legal pilot map, else the rule it breaks."""
    half = cfg["occ_half"]
    pairs = sorted(cfg["pilot_bin"])
    if not 1 <= len(pairs) <= MAX_PILOT_PAIRS:
        return "pair count"
    for k in pairs:
        if k < -half or k + 1 > half:
            return "outside occupied band"
        if k <= 0 <= k + 1:
            return "on DC"
    for lower, upper in zip(pairs, pairs[1:]):
        if upper <= lower + 1:
            return "overlap"
    if pairs[-1] + 1 - pairs[0] < half:
        return "span below half the occupied band"
    return None


# Constellations


def gray_axis(bits_msb_first):
    """Amplitude L-1-2i of the level whose Gray code the bits give."""
    m = len(bits_msb_first)
    gray = 0
    for bit in bits_msb_first:
        gray = (gray << 1) | int(bit)
    level = 0
    shift = gray
    while shift:
        level ^= shift
        shift >>= 1
    return (1 << m) - 1 - 2 * level


SCALE = {BPSK: 1.0, QPSK: 1 / np.sqrt(2), QAM16: 1 / np.sqrt(10), QAM64: 1 / np.sqrt(42), QAM256: 1 / np.sqrt(170)}


def map_bits(bits, modulation):
    """Map a flat bit array onto unit-energy Gray points, one point per b bits."""
    b = BITS_PER_SYMBOL[modulation]
    groups = np.asarray(bits, dtype=np.int64).reshape(-1, b)
    if modulation == BPSK:
        return (1.0 - 2.0 * groups[:, 0]).astype(complex)
    half = b // 2
    re = np.array([gray_axis(g[:half]) for g in groups], dtype=float)
    im = np.array([gray_axis(g[half:]) for g in groups], dtype=float)
    return (re + 1j * im) * SCALE[modulation]


def axis_levels(m):
    """Amplitudes and Gray bit rows of one axis of 2^m levels, level index order."""
    levels = 1 << m
    amplitude = np.array([levels - 1 - 2 * i for i in range(levels)], dtype=float)
    bits = np.array([[((i ^ (i >> 1)) >> (m - 1 - j)) & 1 for j in range(m)] for i in range(levels)])
    return amplitude, bits


# Known sequences


def training_coefficients(cfg):
    """C(k) for k = 1 .. H, QPSK from the training sequence."""
    half = cfg["occ_half"]
    bits = prbs(2 * half).reshape(half, 2)
    return ((1 - 2 * bits[:, 0]) + 1j * (1 - 2 * bits[:, 1])) / np.sqrt(2)


def ces_values(cfg):
    """CES value of every occupied subcarrier, in ascending k."""
    return 1.0 - 2.0 * prbs(2 * cfg["occ_half"])


def pilot_polarity(count):
    """p(d) for data symbols d = 0 .. count-1."""
    return 1 - 2 * prbs(count)


# Time-domain symbols


def power_scale(cfg):
    """Factor that gives every symbol unit mean power per sample."""
    return 1.0 / np.sqrt(2 * cfg["occ_half"])


def training_block(cfg):
    """B(n), symmetric about (N-1)/2."""
    n_fft = fft_size(cfg)
    half = cfg["occ_half"]
    coeff = training_coefficients(cfg)
    n = np.arange(n_fft) - (n_fft - 1) / 2
    k = np.arange(1, half + 1)
    phase = 2 * np.pi * np.outer(n, k) / n_fft
    return 2 * np.cos(phase) @ coeff * power_scale(cfg)


def symbol_from_bins(cfg, values):
    """Useful part and prefix of a symbol with `values` on the occupied subcarriers."""
    n_fft = fft_size(cfg)
    spectrum = np.zeros(n_fft, dtype=complex)
    spectrum[occupied(cfg) % n_fft] = values
    useful = np.fft.ifft(spectrum) * n_fft * power_scale(cfg)
    return np.concatenate([useful[n_fft - cfg["cp_len"]:], useful])


@dataclass
class Burst:
    """One transmitted burst and what the receiver must recover from it."""

    cfg: dict
    samples: np.ndarray
    bits: list = field(default_factory=list)
    points: list = field(default_factory=list)
    polarity: np.ndarray = None

    @property
    def fft_size(self):
        return fft_size(self.cfg)

    def useful_start(self, symbol):
        """Offset from the burst start of the useful part of symbol m (0 = CES1)."""
        n_fft = self.fft_size
        cp = self.cfg["cp_len"]
        return 2 * n_fft + symbol * (n_fft + cp) + cp


def data_symbol_bins(cfg, points, polarity):
    """Occupied-band values of one data symbol."""
    values = np.zeros(2 * cfg["occ_half"], dtype=complex)
    index = {k: i for i, k in enumerate(occupied(cfg))}
    for lower, upper in pilot_subcarriers(cfg):
        values[index[lower]] = polarity
        values[index[upper]] = -polarity
    for k, point in zip(data_subcarriers(cfg), points):
        values[index[k]] = point
    return values


def build_burst(cfg, rng, num_symbols=None):
    """Transmit one burst with random data bits drawn from `rng`."""
    count = cfg["num_symbols"] if num_symbols is None else num_symbols
    b = BITS_PER_SYMBOL[cfg["modulation"]]
    n_data = len(data_subcarriers(cfg))
    polarity = pilot_polarity(count)
    block = training_block(cfg)
    ces = symbol_from_bins(cfg, ces_values(cfg))
    parts = [block, block, ces, ces]
    bits_all, points_all = [], []
    for d in range(count):
        bits = rng.integers(0, 2, n_data * b)
        points = map_bits(bits, cfg["modulation"])
        parts.append(symbol_from_bins(cfg, data_symbol_bins(cfg, points, polarity[d])))
        bits_all.append(bits)
        points_all.append(points)
    return Burst(cfg=dict(cfg), samples=np.concatenate(parts), bits=bits_all, points=points_all, polarity=polarity)
