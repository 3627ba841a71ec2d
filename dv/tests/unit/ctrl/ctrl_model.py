"""Reference rules of the control unit, written from its specification."""

import math
import re
from dataclasses import dataclass, field
from pathlib import Path

HEADER = Path(__file__).resolve().parents[4] / "sw" / "include" / "hm_regs.h"


@dataclass(frozen=True)
class Build:
    name: str
    num_antennas: int
    fft_max_log2: int
    replay_depth: int
    ring_depth: int


LARGE = Build("large", 4, 11, 16384, 4096)
SMALL = Build("small", 2, 9, 4096, 1024)

# Reason codes
FFT_SIZE = 1
PREFIX = 2
PERIOD = 3
ANT_MASK = 4
FFT_SLOTS = 5
OCC_HALF = 6
PILOT_COUNT = 7
PILOT_RANGE = 8
PILOT_OVERLAP = 9
PILOT_SPAN = 10
MODULATION = 11
SYMBOLS = 12
TRACK_PERIOD = 13
SMOOTH_SPAN = 14
ACQ_WINDOW = 15
REPLAY_FIT = 16
REPLAY_SLOT = 17
BUSY = 18
PLATEAU = 19
NARROW_BAND = 20

# Narrowest occupied half-width that keeps data symbols from locking
MIN_OCC_HALF = 32

# A lock that starts 5N/2 or more after an uncut stream record's start and would cut it needs
# at least 1/2^GUARD_SHIFT of the record's detector metric
GUARD_SHIFT = 1


@dataclass
class Config:
    tag: int = 0
    fft_log2: int = 7
    cp_len: int = 16
    sample_period: int = 4
    ant_mask: int = 0xF
    occ_half: int = 52
    pilot_pairs: int = 4
    pilot_bin: list = field(default_factory=lambda: [-43, -15, 14, 42] + [0] * 12)
    modulation: int = 1
    num_symbols: int = 16
    track_period: int = 4
    block_mode: int = 0
    smooth_span: int = 3
    acq_window: int = 16
    det_threshold: int = 0x4000
    det_plateau: int = 16

    def copy(self):
        other = Config(**{k: v for k, v in self.__dict__.items() if k != "pilot_bin"})
        other.pilot_bin = list(self.pilot_bin)
        return other


def default_config(build):
    cfg = Config()
    cfg.ant_mask = (1 << build.num_antennas) - 1
    return cfg


def register_words(cfg):
    """Return (offset, value) pairs that program cfg into the shadow."""
    words = [
        (0x040, cfg.tag & 0xFF),
        (0x044, (cfg.fft_log2 & 0xF) | (cfg.cp_len & 0x3FF) << 16),
        (0x048, (cfg.sample_period & 0x7F) | (cfg.ant_mask & 0xF) << 8),
        (0x04C, (cfg.occ_half & 0x3FF) | (cfg.pilot_pairs & 0x1F) << 16),
        (
            0x050,
            (cfg.modulation & 0x7)
            | (cfg.block_mode & 1) << 8
            | (cfg.smooth_span & 0x7) << 16
            | (cfg.track_period & 0xF) << 24,
        ),
        (0x054, cfg.num_symbols & 0x3FF),
        (0x058, (cfg.acq_window & 0x1F) | (cfg.det_plateau & 0xFF) << 8),
        (0x05C, cfg.det_threshold & 0xFFFF),
    ]
    for i, value in enumerate(cfg.pilot_bin):
        words.append((0x080 + 4 * i, value & 0x7FF))
    return words


def validate(cfg, build):
    """Return the reason code that a commit of cfg gets, 0 when legal."""
    size = 1 << cfg.fft_log2
    active = bin(cfg.ant_mask & 0xF).count("1")
    half = cfg.occ_half
    pairs = cfg.pilot_pairs
    used = cfg.pilot_bin[: min(pairs, 16)]
    failed = []

    if not 7 <= cfg.fft_log2 <= build.fft_max_log2:
        failed.append(FFT_SIZE)
    if cfg.cp_len < size // 16 or cfg.cp_len > size // 4:
        failed.append(PREFIX)
    if cfg.sample_period < 4:
        failed.append(PERIOD)
    if cfg.ant_mask == 0 or cfg.ant_mask >> build.num_antennas:
        failed.append(ANT_MASK)
    if active > cfg.sample_period:
        failed.append(FFT_SLOTS)
    if half < 2 * pairs or half > 7 * size // 16 - 1:
        failed.append(OCC_HALF)
    if not 1 <= pairs <= 16:
        failed.append(PILOT_COUNT)
    if any(k < -half or k + 1 > half or k in (0, -1) for k in used):
        failed.append(PILOT_RANGE)
    if any(abs(a - b) < 2 for i, a in enumerate(used) for b in used[i + 1 :]):
        failed.append(PILOT_OVERLAP)
    if not used or max(used) + 1 - min(used) < half:
        failed.append(PILOT_SPAN)
    if cfg.modulation > 4:
        failed.append(MODULATION)
    if cfg.num_symbols == 0:
        failed.append(SYMBOLS)
    if not 2 <= cfg.track_period <= 8:
        failed.append(TRACK_PERIOD)
    if cfg.smooth_span not in (1, 3, 5, 7):
        failed.append(SMOOTH_SPAN)
    if not 8 <= cfg.acq_window <= 16 or cfg.acq_window % 4:
        failed.append(ACQ_WINDOW)
    if cfg.block_mode and (2 + cfg.num_symbols) * size * active > build.replay_depth:
        failed.append(REPLAY_FIT)
    if cfg.block_mode and 2 * size * active > (size + cfg.cp_len) * cfg.sample_period:
        failed.append(REPLAY_SLOT)
    if cfg.det_plateau > plateau_limit(size, cfg.det_threshold):
        failed.append(PLATEAU)
    if half < MIN_OCC_HALF:
        failed.append(NARROW_BAND)
    return min(failed) if failed else 0


# Plateau rule: SNR of the budget's burst, threshold bins and the vectors after the apex
PLATEAU_SNR_DB = 10.0
PLATEAU_BINS = 16
PLATEAU_MARGIN = 17


def plateau_start(threshold):
    """Coherent pairs k/N at which the mean metric of a burst at PLATEAU_SNR_DB reaches `threshold`."""
    snr = 10 ** (PLATEAU_SNR_DB / 10)
    root = math.sqrt(threshold / 65536)
    return root * (1 + 2 / snr) / (2 - root)


def plateau_fraction(threshold):
    """Plateau room N - k at the worst threshold of the bin, in units of N/1024; None if never reached."""
    width = 65536 // PLATEAU_BINS
    worst = (threshold // width + 1) * width - 1
    room = 1 - plateau_start(worst)
    return math.floor(1024 * room) if room > 0 else None


def plateau_limit(size, threshold=0x4000):
    """Largest det_plateau that the acquisition budget allows at N = size, -1 when none does."""
    fraction = plateau_fraction(threshold)
    if fraction is None:
        return -1
    return (fraction * size + 1024 * PLATEAU_MARGIN) // 4096


def legal_config(rng, build, tag=0):
    """Draw a random legal configuration."""
    while True:
        cfg = Config(tag=tag)
        cfg.fft_log2 = rng.randint(7, build.fft_max_log2)
        size = 1 << cfg.fft_log2
        cfg.cp_len = rng.randint(size // 16, size // 4)
        cfg.ant_mask = rng.randint(1, (1 << build.num_antennas) - 1)
        cfg.sample_period = rng.randint(4, 8)
        pairs = rng.randint(1, 16)
        cfg.pilot_pairs = pairs
        cfg.occ_half = rng.randint(max(2 * pairs, MIN_OCC_HALF), 7 * size // 16 - 1)
        half = cfg.occ_half
        lows = [-half, half - 1] if pairs > 1 else [-(half // 2) - 1]
        candidates = [k for k in range(-half + 2, half - 2) if k not in (-2, -1, 0)]
        rng.shuffle(candidates)
        for k in candidates:
            if len(lows) >= pairs:
                break
            if all(abs(k - other) >= 2 for other in lows):
                lows.append(k)
        if len(lows) < pairs:
            continue
        rng.shuffle(lows)
        cfg.pilot_bin = lows + [0] * (16 - pairs)
        cfg.modulation = rng.randint(0, 4)
        cfg.num_symbols = rng.randint(1, 40)
        cfg.track_period = rng.randint(2, 8)
        cfg.smooth_span = rng.choice([1, 3, 5, 7])
        cfg.acq_window = rng.choice([8, 12, 16])
        cfg.det_threshold = rng.randint(0, 0xFFFF)
        limit = plateau_limit(size, cfg.det_threshold)
        if limit < 0:
            continue
        cfg.det_plateau = min(rng.randint(0, 0xFF), limit)
        cfg.block_mode = 0
        if validate(cfg, build) == 0:
            return cfg


def mutate(rng, cfg):
    """Change one to three fields across their whole register range."""
    out = cfg.copy()
    ranges = {
        "fft_log2": 15,
        "cp_len": 1023,
        "sample_period": 127,
        "ant_mask": 15,
        "occ_half": 1023,
        "pilot_pairs": 31,
        "modulation": 7,
        "num_symbols": 1023,
        "track_period": 15,
        "block_mode": 1,
        "smooth_span": 7,
        "acq_window": 31,
        "det_plateau": 255,
        "det_threshold": 0xFFFF,
    }
    for _ in range(rng.randint(1, 3)):
        name = rng.choice(list(ranges) + ["pilot"])
        if name == "pilot":
            index = rng.randrange(16)
            out.pilot_bin[index] = rng.randint(-1024, 1023)
        else:
            out.__dict__[name] = rng.randint(0, ranges[name])
    return out


def symbol_end(start, size, cp_len, symbol):
    """Last useful sample of data symbol `symbol`."""
    return start + 2 * size + (symbol + 3) * (size + cp_len) - 1


def guard_offset(size):
    """First vector of a record's own symbols after its start, as far as the lock guard goes."""
    return 2 * size + size // 2


def lock_refused(metric, record_metric, offset, size, to_end=None):
    """Whether a lock that would cut an uncut stream record is dropped.

    `metric` and `record_metric` are the detector peak metrics of the lock's candidate and of the
    record's burst.
    `offset` is the lock's start less the record's start, in vectors, for an N of `size`.
    `to_end` is the end of the record's last data symbol less the lock's start, given when the
    lock falls in that symbol.
    """
    tail = to_end is not None and to_end <= size
    return offset >= guard_offset(size) and not tail and (metric << GUARD_SHIFT) < record_metric


def symbols_before(start, size, cp_len, num_symbols, limit):
    """Data symbols whose last useful sample comes before time `limit`."""
    count = 0
    while count < num_symbols and symbol_end(start, size, cp_len, count) < limit:
        count += 1
    return count


def header_defines():
    """Numeric #define values of the C register header."""
    values = {}
    pattern = re.compile(r"#define\s+(HM_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u?\s*$")
    for line in HEADER.read_text().splitlines():
        match = pattern.match(line.strip())
        if match:
            values[match.group(1)] = int(match.group(2), 0)
    return values
