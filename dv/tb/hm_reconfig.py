"""Configuration sets and the per-set scoreboard."""

import math
from dataclasses import dataclass, field

import numpy as np
from cocotb.triggers import RisingEdge

from hm_model import airif
from hm_monitors import check_width, read_struct

LATENCY_MARGIN = 600
UNKNOWN_CUT = -1

# Build limits as (antennas, largest fft_log2, replay store depth)
BUILD_LIMITS = {0: (4, 11, 16384), 1: (2, 9, 4096)}


# Narrowest occupied half-width that the NARROW_BAND rule accepts
MIN_OCC_HALF = 32

def plateau_too_long(cfg, snr=10.0):
    """PLATEAU rule of the Validation section, from its plateau-start formula at 10 dB."""
    n_fft = 1 << cfg["fft_log2"]
    threshold = (4096 * (cfg["det_threshold"] >> 12) + 4095) / 65536
    if threshold > (1 + 1 / snr) ** -2:
        return True
    root = math.sqrt(threshold)
    room = math.floor(1024 * (1 - root * (1 + 2 / snr) / (2 - root)))
    return 4096 * cfg["det_plateau"] > room * n_fft + 17408


def validate(cfg, build):
    """Reason code of the control unit's validator for `cfg`, 0 for a legal set."""
    antennas, max_log2, store = BUILD_LIMITS[build]
    n_fft = 1 << cfg["fft_log2"]
    cp = cfg["cp_len"]
    period = cfg["sample_period"]
    mask = cfg["ant_mask"]
    n_act = bin(mask).count("1")
    half = cfg["occ_half"]
    pairs = cfg["pilot_pairs"]
    bins = [((k & 0x7FF) ^ 0x400) - 0x400 for k in cfg["pilot_bin"][: min(pairs, airif.MAX_PILOT_PAIRS)]]
    failed = []
    failed.append(cfg["fft_log2"] < 7 or cfg["fft_log2"] > max_log2)
    failed.append(cp < n_fft // 16 or cp > n_fft // 4)
    failed.append(period < 4)
    failed.append(mask == 0 or mask >> antennas != 0)
    failed.append(n_act > period)
    failed.append(half < 2 * pairs or half > 7 * n_fft // 16 - 1)
    failed.append(pairs < 1 or pairs > airif.MAX_PILOT_PAIRS)
    failed.append(any(k < -half or k + 1 > half or k in (0, -1) for k in bins))
    failed.append(any(abs(a - b) < 2 for i, a in enumerate(bins) for b in bins[i + 1 :]))
    failed.append(bool(bins) and max(k + 1 for k in bins) - min(bins) < half)
    failed.append(cfg["modulation"] > 4)
    failed.append(cfg["num_symbols"] == 0)
    failed.append(cfg["track_period"] < 2 or cfg["track_period"] > 8)
    failed.append(cfg["smooth_span"] not in (1, 3, 5, 7))
    failed.append(cfg["acq_window"] < 8 or cfg["acq_window"] > 16 or cfg["acq_window"] % 4 != 0)
    block = bool(cfg["block_mode"])
    failed.append(block and (2 + cfg["num_symbols"]) * n_fft * n_act > store)
    failed.append(block and 2 * n_fft * n_act > (n_fft + cp) * period)
    failed.append(False)
    failed.append(plateau_too_long(cfg))
    failed.append(half < MIN_OCC_HALF)
    for code, fails in enumerate(failed, 1):
        if fails:
            return code
    return 0


def pilot_map(rng, half, pairs):
    """Legal lower bins of `pairs` pilot pairs inside +-`half`, spanning at least `half`."""
    while True:
        low = -half + int(rng.integers(0, max(1, half // 4)))
        high = half - 1 - int(rng.integers(0, max(1, half // 4)))
        inner = rng.choice(np.arange(low + 2, high - 1), size=pairs - 2, replace=False) if pairs > 2 else []
        bins = sorted([low, high, *[int(k) for k in inner]])
        cfg = {"occ_half": half, "pilot_bin": bins}
        if airif.check_pilot_map(cfg) is None:
            return bins


def random_set(rng, build, tag, sizes=(7, 7, 8, 8, 9, 10, 11), max_symbols=5):
    """A legal set that varies every field the reconfiguration target names."""
    antennas, max_log2, store = BUILD_LIMITS[build]
    while True:
        log2 = int(rng.choice([s for s in sizes if s <= max_log2]))
        n_fft = 1 << log2
        mask = int(rng.integers(1, 1 << antennas))
        period = int(rng.choice((4, 4, 4, 5, 6)))
        half = max(int(rng.integers(3 * n_fft // 16, 7 * n_fft // 16)), MIN_OCC_HALF)
        pairs = int(rng.integers(2, min(16, half // 4) + 1))
        cfg = airif.make_config(
            tag=tag & 0xFF,
            fft_log2=log2,
            cp_len=int(rng.integers(n_fft // 16, n_fft // 4 + 1)),
            sample_period=period,
            ant_mask=mask,
            occ_half=half,
            pilot_bin=pilot_map(rng, half, pairs),
            modulation=int(rng.integers(0, 5)),
            num_symbols=int(rng.integers(2, max_symbols + 1)),
            track_period=int(rng.integers(2, 9)),
            block_mode=int(rng.random() < 0.3),
            smooth_span=int(rng.choice((1, 3, 5, 7))),
            acq_window=int(rng.choice((12, 16))),
            det_plateau=max(n_fft // 16, 8),
        )
        if validate(cfg, build) == 0:
            return cfg


# Ways to break one validator rule, applied to a legal set
BREAKS = (
    lambda c, r: {"fft_log2": int(r.choice((6, 12, 15)))},
    lambda c, r: {"cp_len": (1 << c["fft_log2"]) // 16 - 1},
    lambda c, r: {"cp_len": (1 << c["fft_log2"]) // 4 + 1},
    lambda c, r: {"sample_period": int(r.integers(0, 4))},
    lambda c, r: {"ant_mask": 0},
    lambda c, r: {"occ_half": 7 * (1 << c["fft_log2"]) // 16},
    lambda c, r: {"pilot_pairs": 17},
    lambda c, r: {"pilot_bin": [0, *c["pilot_bin"][1:]]},
    lambda c, r: {"pilot_bin": [c["pilot_bin"][0], c["pilot_bin"][0] + 1, *c["pilot_bin"][2:]]},
    lambda c, r: {"pilot_bin": [1, 3], "pilot_pairs": 2},
    lambda c, r: {"modulation": int(r.integers(5, 8))},
    lambda c, r: {"num_symbols": 0},
    lambda c, r: {"track_period": int(r.choice((0, 1, 9, 15)))},
    lambda c, r: {"smooth_span": int(r.choice((0, 2, 4, 6)))},
    lambda c, r: {"acq_window": int(r.choice((4, 10, 20)))},
    lambda c, r: {"block_mode": 1, "num_symbols": 1023},
    lambda c, r: {"block_mode": 1, "ant_mask": 0xF, "sample_period": 4, "num_symbols": 2, "fft_log2": 7, "cp_len": 8,
                  "occ_half": 40, "pilot_bin": [-40, 20], "pilot_pairs": 2},
)


def illegal_set(rng, build, base):
    """Break one rule of the legal set `base`; return the set and its expected reason."""
    while True:
        cfg = dict(base)
        cfg.update(BREAKS[int(rng.integers(len(BREAKS)))](base, rng))
        if "pilot_bin" in cfg and "pilot_pairs" not in cfg:
            cfg["pilot_pairs"] = len(cfg["pilot_bin"])
        reason = validate(cfg, build)
        if reason:
            return cfg, reason


def describe(cfg):
    return (f"tag 0x{cfg['tag']:02x} N={1 << cfg['fft_log2']} CP={cfg['cp_len']} R={cfg['sample_period']} "
            f"mask 0x{cfg['ant_mask']:x} {airif.MODULATION_NAMES.get(cfg['modulation'], cfg['modulation'])} "
            f"M={cfg['track_period']} P={cfg['pilot_pairs']} S={cfg['num_symbols']} block {cfg['block_mode']}")


def symbol_end(start, cfg, symbol):
    """Last useful vector of data symbol `symbol` of a burst that starts at vector `start`."""
    n_fft = airif.fft_size(cfg)
    return start + 2 * n_fft + (symbol + 3) * (n_fft + cfg["cp_len"]) - 1


def latency_bound(cfg):
    return 2 * (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"] + LATENCY_MARGIN


def kept_symbols(old_start, old_cfg, new_start):
    """Data symbols of a burst that a burst starting at `new_start` leaves valid."""
    count = 0
    while count < old_cfg["num_symbols"] and symbol_end(old_start, old_cfg, count) - new_start < 0:
        count += 1
    return count


@dataclass
class PlannedBurst:
    """One transmitted burst, the set it must run on and what left for it."""

    cfg: dict
    burst: airif.Burst
    start: int
    kept: int = None
    ant_drop: tuple = ()
    drop_edges: tuple = ()
    latency_checked: bool = True
    burst_id: int = None
    symbols: dict = field(default_factory=dict)
    aborts: list = field(default_factory=list)
    beyond: int = 0
    bit_errors: int = 0
    bits: int = 0
    worst_latency: int = None
    slot: int = 0
    optional: bool = False
    epsilon: float = 0.0
    last_snr: int = None
    stream: object = None
    cut_optional: bool = False
    beyond_symbols: set = field(default_factory=set)
    fallback: int = None
    records: list = field(default_factory=list)

    @property
    def replayed(self):
        """A block-mode burst whose records come from its replay."""
        return bool(self.cfg["block_mode"]) and self.fallback == 0

    @property
    def expected_symbols(self):
        return self.cfg["num_symbols"] if self.kept is None else self.kept

    @property
    def complete(self):
        if self.kept == UNKNOWN_CUT:
            return False
        if self.kept is not None:
            return bool(self.aborts) or self.left_whole
        return len(self.symbols) == self.cfg["num_symbols"]

    @property
    def left_whole(self):
        """A burst cut in late whose last record left before the new burst locked is not cut."""
        return self.cut_optional and not self.aborts and \
            len(self.symbols) + len(self.beyond_symbols) == self.cfg["num_symbols"]

    @property
    def was_cut(self):
        return bool(self.aborts)


class SetScoreboard:
    """Ties every record to one planned burst and checks it against that burst's whole set.

    Burst ids are taken in admission order and freed when their burst is
    complete, so the check runs past the 8-bit wrap of the id. A stored
    burst's records leave only with its replay, after the records of later
    bursts, so a new id is placed by its distance from the next expected id.
    """

    def __init__(self, log, arrival_clock=None, max_bit_error_rate=0.0):
        self.log = log
        self.arrival_clock = arrival_clock
        self.max_bit_error_rate = max_bit_error_rate
        self.planned = []
        self.next_index = 0
        self.next_id = 0
        self.by_id = {}
        self.errors = []
        self.records = 0
        self.latency_failures = []
        self.worst = None

    def plan(self, item):
        self.planned.append(item)
        return item

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def _item(self, burst_id, header):
        item = self.by_id.get(burst_id)

        # Pass over a burst that may or may not be admitted when this record is not its abort record
        # and a later burst is planned
        while item is None and self.next_index + 1 < len(self.planned) and self.planned[self.next_index].optional \
                and not (header["abort"] and header["none_valid"]):
            self.next_index += 1
        if item is None:
            # Reserve the ids of earlier bursts whose records have not appeared yet
            ahead = (burst_id - self.next_id) & 0xFF
            if self.next_index < len(self.planned) and self.planned[self.next_index].optional:
                ahead = 0
            if ahead >= 128 or self.next_index + ahead >= len(self.planned):
                self.error(f"records of burst id {burst_id} match no planned burst")
                return None
            for step in range(ahead + 1):
                waiting = self.planned[self.next_index]
                waiting.burst_id = (self.next_id + step) & 0xFF
                self.by_id[waiting.burst_id] = waiting
                self.next_index += 1
            item = self.by_id[burst_id]
            self.next_id = (burst_id + 1) & 0xFF
        return item

    def check(self, record, end_clock=None):
        hdr = record.header
        item = self._item(hdr["burst_id"], hdr)
        if item is None:
            return
        self.records += 1
        item.records.append(record)
        cfg = item.cfg
        name = f"burst {hdr['burst_id']} symbol {hdr['symbol']}"
        if hdr["tag"] != cfg["tag"]:
            self.error(f"{name}: tag 0x{hdr['tag']:02x} but the burst runs on set 0x{cfg['tag']:02x}")
        if item.fallback is None:
            item.fallback = hdr["fallback"]
        if hdr["fallback"] and not cfg["block_mode"]:
            self.error(f"{name}: fallback flag in successive mode")
        elif hdr["fallback"] != item.fallback:
            self.error(f"{name}: fallback flag {hdr['fallback']}, the burst's first record {item.fallback}")
        if hdr["reserved"]:
            self.error(f"{name}: reserved header bits 0x{hdr['reserved']:x}")
        if hdr["abort"]:
            self._check_abort(item, record, name)
        else:
            self._check_data(item, record, name, end_clock)
        if item.complete:
            self.by_id.pop(hdr["burst_id"], None)

    def _check_abort(self, item, record, name):
        hdr = record.header
        item.aborts.append(hdr)

        # Take the cut point from the abort record where the test cannot place it
        if item.kept == UNKNOWN_CUT:
            item.kept = 0 if hdr["none_valid"] else hdr["symbol"] + 1
            for symbol in [d for d in item.symbols if d >= item.kept]:
                item.beyond += item.symbols.pop(symbol)
        if item.kept is None:
            self.error(f"{name}: abort record for a burst that is not cut")
            return
        if len(item.aborts) > 1:
            self.error(f"{name}: second abort record")
        if len(record.llr):
            self.error(f"{name}: abort record carries {len(record.llr)} beats")
        want_symbol = max(item.kept - 1, 0)
        if hdr["symbol"] != want_symbol or hdr["none_valid"] != int(item.kept == 0):
            self.error(f"{name}: abort names symbol {hdr['symbol']} none_valid {hdr['none_valid']}, "
                       f"expected {want_symbol} none_valid {int(item.kept == 0)}")
        missing = [d for d in range(item.kept) if d not in item.symbols]
        if missing:
            self.error(f"{name}: abort record before valid symbols {missing[:8]}")

    def _check_data(self, item, record, name, end_clock):
        hdr = record.header
        cfg = item.cfg
        symbol = hdr["symbol"]
        if symbol >= cfg["num_symbols"]:
            self.error(f"{name}: beyond the set's {cfg['num_symbols']} symbols")
            return
        if item.aborts:
            self.error(f"{name}: record after the abort record")
        if item.kept not in (None, UNKNOWN_CUT) and symbol >= item.kept:
            item.beyond += 1
            if symbol in item.beyond_symbols:
                self.error(f"{name}: left twice")
            item.beyond_symbols.add(symbol)
            return
        item.symbols[symbol] = item.symbols.get(symbol, 0) + 1
        if item.symbols[symbol] > 1:
            self.error(f"{name}: left {item.symbols[symbol]} times")
        if hdr["first"] != int(symbol == 0) or hdr["last"] != int(symbol == cfg["num_symbols"] - 1) or hdr["none_valid"]:
            self.error(f"{name}: flags first {hdr['first']} last {hdr['last']} none_valid {hdr['none_valid']}")
        edge = item.ant_drop is not None and self._drop_edge(item, symbol)
        if item.ant_drop is not None and not edge:
            want_drop = int(any(symbol >= d for d in item.ant_drop))
            if hdr["ant_drop"] != want_drop:
                self.error(f"{name}: antenna-drop flag {hdr['ant_drop']}, expected {want_drop}")
        bits = airif.BITS_PER_SYMBOL[cfg["modulation"]]
        n_data = len(airif.data_subcarriers(cfg))
        if record.llr.shape[0] != n_data:
            self.error(f"{name}: {record.llr.shape[0]} beats, the set has {n_data} data subcarriers")
            return
        if np.any(record.llr[:, bits:] != 0):
            self.error(f"{name}: lanes past the modulation's {bits} bits are not zero")
        sent = item.burst.bits[symbol].reshape(-1, bits)
        errors = int(np.count_nonzero((record.llr[:, :bits] < 0).astype(np.int64) != sent))
        item.bit_errors += errors
        item.bits += sent.size
        if errors > self.max_bit_error_rate * sent.size and not edge:
            self.error(f"{name}: {errors} of {sent.size} hard decisions wrong, so the record does not follow its set")
        # The latency bound holds in successive mode only
        if end_clock is not None and self.arrival_clock is not None and item.latency_checked and not item.replayed:
            last = self.arrival_clock(symbol_end(item.start, cfg, symbol))
            if last is not None:
                latency = end_clock - last
                item.worst_latency = max(item.worst_latency or latency, latency)
                bound = latency_bound(cfg)
                if self.worst is None or latency - bound > self.worst[0] - self.worst[1]:
                    self.worst = (latency, bound, name)
                if latency > bound:
                    self.latency_failures.append(f"{name}: {latency} clocks, bound {bound}")

    @staticmethod
    def _drop_edge(item, symbol):
        """Symbols whose frame may or may not see a drop that the test cannot place exactly."""
        return symbol in item.drop_edges

    def finish(self):
        """Check that every planned burst left whole or was closed by its abort record."""
        lost = duplicated = 0
        for number, item in enumerate(self.planned):
            want = item.expected_symbols
            missing = [d for d in range(want) if d not in item.symbols]
            lost += len(missing)
            duplicated += sum(count - 1 for count in item.symbols.values())
            if item.burst_id is None and item.optional:
                continue
            if item.burst_id is None:
                self.error(f"planned burst {number} ({describe(item.cfg)}) left no record")
            elif missing:
                self.error(f"planned burst {number} (id {item.burst_id}): symbols {missing[:8]} never left")
            if item.kept is not None and item.burst_id is not None and not item.aborts and not item.left_whole:
                self.error(f"planned burst {number} (id {item.burst_id}): no abort record")
        return lost, duplicated


# Sample stream of hm_ingress (hm_sample_t), most significant field first
SAMPLE_FIELDS = (
    ("antenna", 2, False),
    ("time_index", 24, False),
    ("vector_last", 1, False),
    ("clipped", 1, False),
    ("substituted", 1, False),
    ("re", 12, True),
    ("im", 12, True),
)
TIME_WRAP = 1 << 24
DC_ONE = 1 << 20


class ConditioningProbe:
    """Antennas of every vector at hm_ingress's output, and optionally every conditioned sample.

    The join latches the antenna mask at each vector start, so the first
    vector that holds a new set of antennas is where an activation took
    effect. With `keep_samples` every sample is kept with the
    burst_active_i value that it sampled. A sample on smp_o was loaded at
    the previous edge, so that is the value seen one callback earlier.

    Positions are instants at the ports, not time indices. A change to a
    mask with no antenna of the old one drains the instants that the old
    lanes still hold, and they form no vector (Ingress section, Join), so
    the time index falls behind the instants by one or two.
    Each vector's instant is found from the clock of its first sample and
    the arrival clocks of `tb`.
    """

    # Clocks by which a vector may start later than the first one, below R = 4
    ARRIVAL_SLACK = 2

    def __init__(self, dut, num_antennas, log, keep_samples=False, tb=None):
        ingress = dut.u_top.u_ingress
        self.tb = tb
        self.offsets = [(0, 0)]
        self.lag = None
        self.instant = -1
        self.clk = dut.clk
        self.valid = ingress.smp_valid_o
        self.data = ingress.smp_o
        self.active = ingress.burst_active_i
        check_width(self.data, SAMPLE_FIELDS, "smp_o")
        self.keep_samples = keep_samples
        self.samples = [{} for _ in range(num_antennas)]
        self.mask_changes = []
        self.log = log
        self.reports = 0
        self.compared = 0
        self.differing = 0

    async def run(self):
        before = 0
        mask = joined = 0
        last = None
        opened = False
        while True:
            await RisingEdge(self.clk)
            if int(self.valid.value):
                s = read_struct(self.data, SAMPLE_FIELDS)
                if not opened:
                    self.follow(s["time_index"])
                    opened = True
                position = (s["time_index"] + self.offsets[-1][1]) % TIME_WRAP
                mask |= 1 << s["antenna"]
                joined |= (not s["substituted"]) << s["antenna"]
                if s["vector_last"]:
                    if (mask, joined) != last:
                        self.mask_changes.append((position, mask, joined))
                        last = (mask, joined)
                    mask = joined = 0
                    opened = False
                if self.keep_samples:
                    self.samples[s["antenna"]][position] = (s["re"], s["im"], before, s["substituted"])
            if self.keep_samples:
                before = int(self.active.value)

    def follow(self, time_index):
        """Find the instant of the vector that starts now, and note a change of its distance to the time index."""
        if self.tb is None:
            return
        arrivals = self.tb.arrivals
        if self.lag is None:
            if time_index >= len(arrivals):
                return
            self.lag = self.tb.cycle - arrivals[time_index]
            self.instant = time_index
            return
        while self.instant + 1 < len(arrivals) and arrivals[self.instant + 1] + self.lag <= self.tb.cycle + self.ARRIVAL_SLACK:
            self.instant += 1
        offset = self.instant - time_index
        if offset != self.offsets[-1][1]:
            self.log.info("time index %d holds instant %d, %d behind", time_index, self.instant, offset)
            self.offsets.append((self.instant, offset))

    def time_index(self, instant):
        """Time index that the design gives the samples of `instant` at the ports."""
        offset = next(o for first, o in reversed(self.offsets) if first <= instant)
        return (instant - offset) % TIME_WRAP

    def dropped_before(self, instant):
        """Instants dropped just before the vector of `instant` by a mask change with no antenna in common."""
        after = next((o for first, o in reversed(self.offsets) if first <= instant), 0)
        before = next((o for first, o in reversed(self.offsets) if first <= instant - 1), 0)
        return after - before

    def switch(self, first, length, mask):
        """Chunk position of the first vector in the chunk with antenna set `mask` after another set, or None."""
        previous = None
        for time_index, seen, _ in self.mask_changes:
            position = (time_index - first) % TIME_WRAP
            if seen == mask and seen != previous and position < length:
                return position
            previous = seen
        return None

    def joined(self, first, length, antenna, position):
        """Chunk position of the first vector from `position` on in which `antenna` is not substituted.

        An antenna that enters the mask starts late and can be substituted in
        its first vectors (Ingress section, Join).
        """
        state = None
        for time_index, _, present in self.mask_changes:
            at = (time_index - first) % TIME_WRAP
            if at >= length:
                continue
            if at <= position:
                state = present
                continue
            if state is not None and state >> antenna & 1:
                return position
            if present >> antenna & 1:
                return at
            state = present
        return position if state is not None and state >> antenna & 1 else length

    def compare(self, label, antenna, first, x_re, x_im, y_re, y_im, frozen, t_re, t_im):
        """Log the first output and the first freeze difference of one antenna over one chunk."""
        if not self.keep_samples:
            return True
        seen = self.samples[antenna]
        count = len(y_re)
        rtl = [seen.pop((first + k) % TIME_WRAP, None) for k in range(count)]
        missing = sum(1 for r in rtl if r is None)
        out_bad = [k for k, r in enumerate(rtl) if r is not None and (r[0] != y_re[k] or r[1] != y_im[k])]
        freeze_bad = [k for k, r in enumerate(rtl) if r is not None and bool(r[2]) != bool(frozen[k])]
        self.compared += count - missing
        if not out_bad and not freeze_bad:
            return True
        self.differing += 1
        self.reports += 1
        if self.reports > 40:
            return False
        text = [f"DC probe {label}: antenna {antenna}, chunk from vector {first}, {count} samples, {missing} not seen"]
        if out_bad:
            k = out_bad[0]
            r = rtl[k]
            text.append(
                f"{len(out_bad)} outputs differ, first at chunk sample {k} (vector {first + k}): RTL ({r[0]}, {r[1]}), "
                f"model ({y_re[k]}, {y_im[k]}), raw ({x_re[k]}, {x_im[k]}), model DC state before it "
                f"({t_re[k] / DC_ONE:.4f}, {t_im[k] / DC_ONE:.4f}) LSB, RTL correction ({x_re[k] - r[0]}, {x_im[k] - r[1]})"
            )
        if freeze_bad:
            k = freeze_bad[0]
            text.append(f"{len(freeze_bad)} freeze flags differ, first at chunk sample {k} (vector {first + k}): "
                        f"RTL {rtl[k][2]}, model {int(frozen[k])}; last at {freeze_bad[-1]}")
            runs = np.flatnonzero(np.diff(np.asarray(frozen, dtype=np.int64)))
            text.append(f"model freeze edges at chunk samples {runs[:8].tolist()}")
            flags = np.array([r[2] if r is not None else -1 for r in rtl])
            text.append(f"RTL freeze edges at chunk samples {np.flatnonzero(np.diff(flags)).tolist()[:8]}")
        self.log.warning("; ".join(text))
        return False

    def forget(self, antenna, first, count):
        if not self.keep_samples:
            return
        seen = self.samples[antenna]
        for k in range(count):
            seen.pop((first + k) % TIME_WRAP, None)
