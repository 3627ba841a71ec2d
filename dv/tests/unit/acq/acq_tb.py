"""cocotb tests of hm_acq with hm_fine behind it."""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import acq_ref

MAX_ANTENNAS = 4
PERIOD = 4
THRESHOLD = 32768
FINE_CLOCKS = 65

CFG_FIELDS = [
    ("tag", 8),
    ("fft_log2", 4),
    ("cp_len", 10),
    ("sample_period", 7),
    ("ant_mask", 4),
    ("occ_half", 10),
    ("pilot_pairs", 5),
    ("pilot_bin", 176),
    ("modulation", 3),
    ("num_symbols", 10),
    ("track_period", 4),
    ("block_mode", 1),
    ("smooth_span", 3),
    ("acq_window", 5),
    ("det_threshold", 16),
    ("det_plateau", 8),
]
SAMPLE_FIELDS = [
    ("antenna", 2),
    ("time_index", 24),
    ("vector_last", 1),
    ("clipped", 1),
    ("substituted", 1),
    ("re", 12),
    ("im", 12),
]
CAND_FIELDS = [("coarse_start", 24), ("peak_metric", 16)]
RESULT_FIELDS = [("locked", 1), ("start", 24), ("coarse_offset", 12), ("peak_metric", 16)]
PAIR_FIELDS = [
    ("antenna", 2),
    ("lag", 11),
    ("last", 1),
    ("right_re", 12),
    ("right_im", 12),
    ("left_re", 12),
    ("left_im", 12),
]
DESC_FIELDS = [
    ("replay", 1),
    ("burst_id", 8),
    ("slot", 2),
    ("kind", 2),
    ("symbol", 10),
    ("last_symbol", 1),
    ("emit", 1),
    ("abort", 1),
    ("fallback", 1),
    ("ant_frame", 4),
    ("ant_use", 4),
    ("exponent", 16),
    ("first_time", 24),
    ("freq", 32),
]
REQ_FIELDS = [
    ("replay", 1),
    ("first_sample", 24),
    ("prefix_skipped", 10),
    ("fft_log2", 4),
    ("ant_mask", 4),
    ("desc", sum(w for _, w in DESC_FIELDS)),
]
CUT_FIELDS = [("replay", 1), ("burst_id", 8), ("last_valid", 10), ("none_valid", 1)]
BEAT_FIELDS = [("first", 1), ("last", 1), ("antenna", 2), ("re", 12), ("im", 12)]
FINE_FIELDS = [("in_range", 1), ("freq", 32), ("residual", 32)]
SIGNED = {"re", "im", "coarse_offset", "right_re", "right_im", "left_re", "left_im", "freq", "residual"}


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def unpack(fields, word):
    out = {}
    for name, width in reversed(fields):
        value = word & ((1 << width) - 1)
        if name in SIGNED and value >> (width - 1):
            value -= 1 << width
        out[name] = value
        word >>= width
    return out


def width(fields):
    return sum(w for _, w in fields)


class Burst:
    """Sample vectors of one or more bursts over a time span."""

    def __init__(self, first_time, length, seed, noise_rms=4.0):
        self.rng = np.random.default_rng(seed)
        self.first_time = first_time
        self.length = length
        self.noise_rms = noise_rms
        self.x = noise_rms / math.sqrt(2) * (
            self.rng.standard_normal((MAX_ANTENNAS, length)) + 1j * self.rng.standard_normal((MAX_ANTENNAS, length))
        )

    def training(self, n):
        size = 1 << n
        half_width = size // 2 - size // 16 - 1
        k = np.arange(1, half_width + 1)
        bits = self.rng.integers(0, 2, (2, half_width))
        coef = ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / math.sqrt(2)
        t = np.arange(size) - (size - 1) / 2
        block = np.zeros(size, dtype=complex)
        for kk, cc in zip(k, coef):
            block += cc * (np.exp(2j * np.pi * kk * t / size) + np.exp(-2j * np.pi * kk * t / size))
        return block / np.sqrt(np.mean(np.abs(block) ** 2))

    def add_burst(self, start, n, eps, snr_db, amplitude=300.0, tail=None):
        """Add [B B] and a random tail with offset eps, return the channel gains."""
        size = 1 << n
        block = self.training(n)
        tail = 3 * size if tail is None else tail
        body = np.concatenate([block, block, (self.rng.standard_normal(tail) + 1j * self.rng.standard_normal(tail)) / math.sqrt(2)])
        offset = start - self.first_time
        skip = max(0, -offset)
        offset = max(0, offset)
        body = body[skip : skip + self.length - offset]
        times = np.arange(len(body)) + start + skip
        rotation = np.exp(2j * np.pi * eps * times / size)
        gains = np.exp(2j * np.pi * self.rng.random(MAX_ANTENNAS)) * (0.6 + 0.8 * self.rng.random(MAX_ANTENNAS))
        noise = amplitude / math.sqrt(10 ** (snr_db / 10))
        for a in range(MAX_ANTENNAS):
            self.x[a, offset : offset + len(body)] = amplitude * gains[a] * body * rotation + noise / math.sqrt(2) * (
                self.rng.standard_normal(len(body)) + 1j * self.rng.standard_normal(len(body))
            )
        return gains

    def integers(self):
        re = np.clip(np.round(self.x.real), -2048, 2047).astype(np.int64)
        im = np.clip(np.round(self.x.imag), -2048, 2047).astype(np.int64)
        return re, im

    def captured(self, mask=0xF):
        re, im = self.integers()
        vectors = {}
        cap_re = acq_ref.capture(re)
        cap_im = acq_ref.capture(im)
        for i in range(self.length):
            vec = np.zeros((MAX_ANTENNAS, 2), dtype=np.int64)
            for a in range(MAX_ANTENNAS):
                if (mask >> a) & 1:
                    vec[a, 0] = cap_re[a, i]
                    vec[a, 1] = cap_im[a, i]
            vectors[(self.first_time + i) & 0xFFFFFF] = vec
        return vectors


class Bench:
    """Drives the sample stream and collects results, pairs and estimates."""

    def __init__(self, dut):
        self.dut = dut
        self.antennas = len(dut.pair_valid_o)
        self.mask = (1 << self.antennas) - 1
        self.ring_depth = 4096 if self.antennas == 4 else 1024
        self.cycle = 0
        self.sent_time = None
        self.time_cycle = {}
        self.results = []
        self.estimates = []
        self.pairs = []
        self.aborts = []
        self.beats = []
        self.descs = []
        self.overflows = []
        self.engine_starts = []

    async def start(self, slots):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.sample_valid_i.value = 0
        dut.cand_valid_i.value = 0
        dut.req_valid_i.value = 0
        dut.sample_i.value = 0
        dut.cand_i.value = 0
        dut.req_i.value = 0
        dut.cut_valid_i.value = 0
        dut.cut_i.value = 0
        dut.acq_slot_i.value = 0
        dut.acq_lock_threshold_i.value = THRESHOLD
        dut.cfg_slots_i.value = pack_slots(slots)
        # Start the clock 1 ns late so that no edge meets the power-up state
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.count())
        cocotb.start_soon(self.monitor())

    async def count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    async def monitor(self):
        dut = self.dut
        pair_width = width(PAIR_FIELDS)
        while True:
            await RisingEdge(dut.clk_i)
            if not dut.rst_ni.value:
                continue
            if dut.acq_valid_o.value:
                self.results.append((self.cycle, unpack(RESULT_FIELDS, int(dut.acq_o.value))))
            if dut.fine_valid_o.value:
                self.estimates.append((self.cycle, unpack(FINE_FIELDS, int(dut.fine_o.value))))
            if dut.fine_abort_o.value:
                self.aborts.append(self.cycle)
            if dut.u_acq.engine_start.value:
                self.engine_starts.append(self.cycle)
            valid = int(dut.pair_valid_o.value)
            if valid:
                word = int(dut.pair_o.value)
                lanes = []
                for a in range(self.antennas):
                    if (valid >> a) & 1:
                        lanes.append(unpack(PAIR_FIELDS, (word >> (a * pair_width)) & ((1 << pair_width) - 1)))
                self.pairs.append((self.cycle, lanes))
            if dut.beat_valid_o.value:
                self.beats.append((self.cycle, unpack(BEAT_FIELDS, int(dut.beat_o.value))))
            if dut.desc_valid_o.value:
                self.descs.append((self.cycle, unpack(DESC_FIELDS, int(dut.desc_o.value))))
            if dut.overflow_o.value:
                self.overflows.append((self.cycle, unpack(DESC_FIELDS, int(dut.overflow_desc_o.value))))

    async def drive(self, burst, mask=None, events=None):
        """Send every vector of the burst, PERIOD clocks per vector.

        events maps a time index to a coroutine function started once that
        vector has been sent.
        """
        dut = self.dut
        re, im = burst.integers()
        mask = self.mask if mask is None else mask
        ants = [a for a in range(MAX_ANTENNAS) if (mask >> a) & 1]
        events = events or {}
        for i in range(burst.length):
            time = (burst.first_time + i) & 0xFFFFFF
            for slot in range(PERIOD):
                await FallingEdge(dut.clk_i)
                if slot < len(ants):
                    a = ants[slot]
                    dut.sample_valid_i.value = 1
                    dut.sample_i.value = pack(
                        SAMPLE_FIELDS,
                        {
                            "antenna": a,
                            "time_index": time,
                            "vector_last": int(slot == len(ants) - 1),
                            "re": re[a, i],
                            "im": im[a, i],
                        },
                    )
                else:
                    dut.sample_valid_i.value = 0
            self.time_cycle[time] = self.cycle
            self.sent_time = time
            if time in events:
                cocotb.start_soon(events[time]())
        await FallingEdge(dut.clk_i)
        dut.sample_valid_i.value = 0

    async def candidate(self, coarse, slot=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cand_valid_i.value = 1
        dut.cand_i.value = pack(CAND_FIELDS, {"coarse_start": coarse & 0xFFFFFF})
        dut.acq_slot_i.value = slot
        await FallingEdge(dut.clk_i)
        dut.cand_valid_i.value = 0


def pack_slots(slots):
    word = 0
    cfg_width = width(CFG_FIELDS)
    for index, slot in enumerate(slots):
        word |= pack(CFG_FIELDS, slot) << (index * cfg_width)
    return word


def slot(n, window=16, mask=0xF):
    return {"fft_log2": n, "acq_window": window, "ant_mask": mask, "sample_period": PERIOD, "cp_len": (1 << n) // 16}


def engine_clocks(n, window):
    """Clocks from the engine start to the result, T_acq of the specification."""
    half = (1 << n) // 2
    return window // 4 * half + half + 5 * (n - 3) + 42


def check_result(dut, bench, vectors, c0, n, window, mask, result):
    expected = acq_ref.acquire(vectors, c0, n, window, mask)
    locked = int(expected["nonzero"] and expected["metric"] >= THRESHOLD)
    dut._log.info(
        "result start %d offset %d metric %d locked %d, reference start %d offset %d metric %d",
        result["start"],
        result["coarse_offset"],
        result["peak_metric"],
        result["locked"],
        expected["start"],
        expected["offset"],
        expected["metric"],
    )
    assert result["start"] == expected["start"], "start differs from the reference"
    assert result["coarse_offset"] == expected["offset"], "coarse offset differs from the reference"
    assert result["peak_metric"] == expected["metric"], "peak metric differs from the reference"
    assert result["locked"] == locked, "lock flag differs from the reference"
    return expected


def check_pairs(bench, vectors, result, n, mask, first_index):
    size = 1 << n
    centre = size + size // 2
    lags = bench.pairs[first_index : first_index + size // 2]
    assert len(lags) == size // 2, f"{len(lags)} lags instead of {size // 2}"
    start = result["start"]
    for j, (_, lanes) in enumerate(lags):
        right = vectors[(start + centre + j) & 0xFFFFFF]
        left = vectors[(start + centre - 1 - j) & 0xFFFFFF]
        ants = [a for a in range(MAX_ANTENNAS) if (mask >> a) & 1]
        assert len(lanes) == len(ants)
        for lane, a in zip(lanes, ants):
            assert lane["lag"] == j and lane["antenna"] == a and lane["last"] == int(j == size // 2 - 1)
            assert (lane["right_re"], lane["right_im"]) == (right[a, 0], right[a, 1]), f"right sample of lag {j}"
            assert (lane["left_re"], lane["left_im"]) == (left[a, 0], left[a, 1]), f"left sample of lag {j}"


async def acquire_case(dut, n, eps, error, snr_db=20.0, window=16, seed=1, short=False):
    """One burst, one candidate, checked bit-exact and against the truth.

    A short case sends only the second training copy with a small margin and
    stops soon after the window, which is all the engine and the pairs read.
    """
    size = 1 << n
    bench = Bench(dut)
    mask = bench.mask
    await bench.start([slot(n, window, mask)] * 4)
    start = 5200
    if short:
        first = start + size - window - 64
        length = size + window + 128
    else:
        first = start - 200
        length = 200 + 2 * size + 2 * size + 64
    burst = Burst(first, length, seed)
    burst.add_burst(start, n, eps, snr_db)
    vectors = burst.captured(mask)
    last_training = start + 2 * size - 1
    c0 = start + error

    async def raise_candidate():
        await bench.candidate(c0)

    dut._log.info("N %d, %d antennas, offset %.3f, coarse error %d, window %d, %d vectors sent",
                  size, bench.antennas, eps, error, window, length)
    await bench.drive(burst, events={last_training + 16: raise_candidate})
    while not bench.results or (bench.results[-1][1]["locked"] and not bench.estimates):
        await ClockCycles(dut.clk_i, 64)
    cycle, result = bench.results[-1]
    expected = check_result(dut, bench, vectors, c0, n, window, mask, result)
    assert result["locked"], "burst not locked"
    assert result["start"] == start, f"start {result['start']} instead of {start}"
    grid = result["coarse_offset"] / 2
    wrapped = (eps - grid + size / 4) % (size / 2) - size / 4
    assert abs(wrapped) <= 0.3, f"grid offset {grid} too far from {eps}"
    check_pairs(bench, vectors, result, n, mask, 0)
    fine_cycle, fine = bench.estimates[-1]
    estimate = fine["freq"] / 2**32 * size
    wrapped_fine = (eps - estimate + size / 4) % (size / 2) - size / 4
    dut._log.info(
        "acquisition %d clocks and fine estimate %d clocks after the last training sample, estimate %.4f",
        cycle - bench.time_cycle[last_training],
        fine_cycle - bench.time_cycle[last_training],
        estimate,
    )
    dut._log.info(
        "engine start to result %d clocks, last pair to estimate %d clocks",
        cycle - bench.engine_starts[-1],
        fine_cycle - bench.pairs[-1][0],
    )
    assert fine["in_range"], "fine estimate out of range"
    assert abs(wrapped_fine) < 0.05, f"fine estimate {estimate} too far from {eps}"
    assert cycle - bench.engine_starts[-1] == engine_clocks(n, window), "engine time differs from T_acq"
    assert fine_cycle - bench.pairs[-1][0] == FINE_CLOCKS, "fine estimate time differs from the specification"
    return expected


async def model_case(dut, n, window, burst, c0, label):
    """Drive any vectors, raise one candidate and check the result and pairs against the model."""
    size = 1 << n
    bench = Bench(dut)
    mask = bench.mask
    await bench.start([slot(n, window, mask)] * 4)
    vectors = burst.captured(mask)
    newest = c0 + 2 * size + window // 2 - 2

    async def raise_candidate():
        await bench.candidate(c0)

    dut._log.info("%s: N %d, window %d, candidate at %d", label, size, window, c0)
    await bench.drive(burst, events={newest + 4: raise_candidate})
    while not bench.results or (bench.results[-1][1]["locked"] and not bench.estimates):
        await ClockCycles(dut.clk_i, 64)
    cycle, result = bench.results[-1]
    check_result(dut, bench, vectors, c0, n, window, mask, result)
    assert cycle - bench.engine_starts[-1] == engine_clocks(n, window), "engine time differs from T_acq"
    if result["locked"]:
        check_pairs(bench, vectors, result, n, mask, 0)
    return result


def low_energy_burst(n, window, c0, first, length):
    """Noise so weak that the norm G is 0 for some hypotheses of the window and not for others."""
    size = 1 << n
    base = c0 - window // 2
    for seed in range(40, 80):
        for rms in (15.0, 16.0, 17.0, 18.0, 14.0, 19.0):
            burst = Burst(first, length, seed, noise_rms=rms)
            vectors = burst.captured()
            norms = [acq_ref.hypothesis(vectors, base + k, n, 0xF)["norm"] for k in range(window)]
            if 0 in norms and any(norms):
                return burst, norms
    raise AssertionError("no seed gives a window with both empty and non-empty norms")


@cocotb.test()
async def test_n512_midway(dut):
    """N = 512, offset midway between grid points."""
    await acquire_case(dut, 9, 17.25, 3)


@cocotb.test()
async def test_n512_quarter_odd(dut):
    """N = 512, offset a quarter past an odd grid point, window of 8, second copy only."""
    await acquire_case(dut, 9, -40.75, -2, window=8, seed=2, short=True)


@cocotb.test()
async def test_n128_edge(dut):
    """N = 128 at the guaranteed edge N/4 - 0.5."""
    await acquire_case(dut, 7, 31.5, -7, seed=3)


@cocotb.test()
async def test_n128_negative_edge(dut):
    """N = 128 at the lower guaranteed edge -N/4 + 0.5."""
    await acquire_case(dut, 7, -31.5, 4, window=12, seed=4)


@cocotb.test()
async def test_n1024(dut):
    """N = 1024, offset a quarter below an even grid point, window of 12, second copy only."""
    await acquire_case(dut, 10, 123.75, -4, window=12, seed=6, short=True)


@cocotb.test()
async def test_n2048_short(dut):
    """N = 2048 with a large offset and the full window, second copy only."""
    await acquire_case(dut, 11, -300.25, 5, seed=5, short=True)


@cocotb.test()
async def test_n2048(dut):
    """N = 2048 with a large offset, full window, long lead-in and tail."""
    await acquire_case(dut, 11, -300.25, 5, seed=5)


@cocotb.test()
async def test_equal_hypotheses(dut):
    """N = 128, a constant input makes every hypothesis equal, so pass 0, lane 0 must win."""
    n = 7
    size = 1 << n
    first = 3000
    burst = Burst(first, 3 * size + 64, 21)
    burst.x[:, :] = 240.0 - 120.0j
    c0 = first + size // 2
    result = await model_case(dut, n, 16, burst, c0, "constant input")
    assert result["start"] == c0 - 8, "the first of equal hypotheses must win"


@cocotb.test()
async def test_empty_norms(dut):
    """N = 128, noise so weak that some lanes have G = 0, where the comparison is not transitive."""
    n = 7
    size = 1 << n
    first = 3000
    c0 = first + size // 2
    burst, norms = low_energy_burst(n, 16, c0, first, 3 * size + 64)
    dut._log.info("norms of the window %s", norms)
    await model_case(dut, n, 16, burst, c0, "low-energy noise")


@cocotb.test()
async def test_centres(dut):
    """N = 256: a window at the junction or first copy locks there, one past B is rejected."""
    n = 8
    size = 1 << n
    bench = Bench(dut)
    await bench.start([slot(n, mask=bench.mask)] * 4)
    first = 9000
    start = first + 600
    burst = Burst(first, 600 + 2 * size + 3 * size, 11)
    burst.add_burst(start, n, 12.25, 25.0)
    vectors = burst.captured(bench.mask)
    # Take the oldest window first, so that each one is still inside the
    # small build's capture ring when its engine ends
    cases = [(start - size, True), (start - size // 2, True), (start, True), (start + size // 2, False)]
    events = {}
    for index, (c0, _) in enumerate(cases):

        async def raise_candidate(c0=c0):
            await bench.candidate(c0)

        events[start + 2 * size + 40 + 200 * index] = raise_candidate
    await bench.drive(burst, events=events)
    await ClockCycles(dut.clk_i, 4 * size)
    assert len(bench.results) == len(cases), f"{len(bench.results)} results for {len(cases)} candidates"
    for (c0, locks), (_, result) in zip(cases, bench.results):
        check_result(dut, bench, vectors, c0, n, 16, bench.mask, result)
        dut._log.info("window at %+d: start %+d, locked %d", c0 - start, result["start"] - start, result["locked"])
        assert result["locked"] == int(locks)
        if locks:
            assert result["start"] == c0, "a symmetric centre locks at its own start"


@cocotb.test()
async def test_cut_off(dut):
    """A second candidate during an acquisition replaces it and is acquired."""
    n = 9
    size = 1 << n
    bench = Bench(dut)
    await bench.start([slot(n, mask=bench.mask)] * 4)
    first = 20000
    start = first + 300
    second = start + size // 4
    burst = Burst(first, 300 + 5 * size, 12)
    burst.add_burst(start, n, -7.75, 20.0)
    burst.add_burst(second, n, 45.25, 20.0)
    vectors = burst.captured(bench.mask)

    async def raise_first():
        await bench.candidate(start + 1)

    async def raise_second():
        await bench.candidate(second - 2)

    events = {start + 2 * size + 16: raise_first, second + 2 * size + 16: raise_second}
    await bench.drive(burst, events=events)
    await ClockCycles(dut.clk_i, 8 * size)
    dut._log.info("results %s, aborts at %s", bench.results, bench.aborts)
    assert len(bench.results) == 1, "the replaced acquisition must give no result"
    assert len(bench.aborts) == 2, "every candidate pulses the abort to hm_fine"
    result = bench.results[0][1]
    check_result(dut, bench, vectors, second - 2, n, 16, bench.mask, result)
    assert result["start"] == second and result["locked"]
    check_pairs(bench, vectors, result, n, bench.mask, 0)
    assert len(bench.estimates) == 1 and bench.estimates[0][1]["in_range"]


def frame_desc(first_sample, burst_id, **fields):
    """Descriptor of a request, every field not given left at zero."""
    values = {name: 0 for name, _ in DESC_FIELDS}
    values.update(burst_id=burst_id, first_time=first_sample & 0xFFFFFF, **fields)
    return values


async def request(bench, first_sample, n, mask, burst_id, wait_ready=True, desc=None):
    dut = bench.dut
    await FallingEdge(dut.clk_i)
    dut.req_valid_i.value = 1
    dut.req_i.value = pack(
        REQ_FIELDS,
        {
            "first_sample": first_sample & 0xFFFFFF,
            "fft_log2": n,
            "ant_mask": mask,
            "desc": pack(DESC_FIELDS, desc or frame_desc(first_sample, burst_id)),
        },
    )
    while True:
        await RisingEdge(dut.clk_i)
        if dut.req_ready_o.value:
            break
    await FallingEdge(dut.clk_i)
    dut.req_valid_i.value = 0


def frames_of(bench):
    frames = []
    for cycle, beat in bench.beats:
        if beat["first"]:
            frames.append([])
        frames[-1].append((cycle, beat))
    return frames


@cocotb.test()
async def test_frames(dut):
    """Back-to-back frame reads, antenna masks and overflow on both sides."""
    n = 7
    size = 1 << n
    bench = Bench(dut)
    await bench.start([slot(n, mask=bench.mask)] * 4)
    first = 100
    burst = Burst(first, 4600, 13, noise_rms=600.0)
    re, im = burst.integers()
    drive = cocotb.start_soon(bench.drive(burst))
    while bench.sent_time is None or bench.sent_time < first + 600:
        await RisingEdge(dut.clk_i)

    # Three frames back to back, then one reaching past the newest vector
    if bench.antennas == 4:
        plan = [(first + 10, 0xF, 1), (first + 200, 0x5, 2), (first + 300, 0x8, 3)]
    else:
        plan = [(first + 10, 0x3, 1), (first + 200, 0x2, 2), (first + 300, 0x1, 3)]

    async def issue_plan():
        for start, mask, burst_id in plan:
            dut.req_valid_i.value = 1
            dut.req_i.value = pack(
                REQ_FIELDS,
                {"first_sample": start, "fft_log2": n, "ant_mask": mask, "desc": pack(DESC_FIELDS, {"burst_id": burst_id})},
            )
            while True:
                await RisingEdge(dut.clk_i)
                if dut.req_ready_o.value:
                    break
            await FallingEdge(dut.clk_i)
        dut.req_valid_i.value = 0

    await FallingEdge(dut.clk_i)
    await issue_plan()
    await ClockCycles(dut.clk_i, 4 * size + 20)
    frames = frames_of(bench)
    assert len(frames) == len(plan)
    for (start, mask, burst_id), frame, (_, desc) in zip(plan, frames, bench.descs):
        ants = [a for a in range(MAX_ANTENNAS) if (mask >> a) & 1]
        assert desc["burst_id"] == burst_id
        assert len(frame) == size * len(ants)
        for index, (_, beat) in enumerate(frame):
            v, k = divmod(index, len(ants))
            i = start + v - first
            assert beat["antenna"] == ants[k]
            assert (beat["re"], beat["im"]) == (re[ants[k], i], im[ants[k], i]), f"beat {index} of frame {burst_id}"
            assert beat["last"] == int(index == len(frame) - 1)
    for previous, following in zip(frames, frames[1:]):
        assert following[0][0] == previous[-1][0] + 1, "back-to-back frames must leave without a gap"
    dut._log.info("three frames back to back, %d beats", sum(len(f) for f in frames))
    assert not bench.overflows

    # A frame that reaches past the newest vector
    now = int(dut.now_time_o.value)
    bench.beats.clear()
    bench.descs.clear()
    ahead = frame_desc(now + 2, 7, kind=2, symbol=5, slot=2, emit=1, ant_use=1, freq=-12345)
    await request(bench, now + 2, n, 0x1, 7, desc=ahead)
    await ClockCycles(dut.clk_i, size + 20)
    assert len(bench.overflows) == 1, "a read ahead of the writes must overflow once"
    frame = frames_of(bench)[0]
    assert frame[0][1]["re"] == 0 and frame[0][1]["im"] == 0, "an unwritten vector leaves as zeros"
    check_overflow(bench.overflows[0], frame[0][0], ahead)
    dut._log.info("read ahead flagged with its descriptor %s", bench.overflows[0][1])

    # A frame whose first vector has been overwritten
    bench.overflows.clear()
    bench.beats.clear()
    now = int(dut.now_time_o.value)
    first_sample = now - bench.ring_depth - 1
    overwritten = frame_desc(first_sample, 9, replay=1, kind=2, symbol=37, slot=3, last_symbol=1, ant_use=3)
    await request(bench, first_sample, n, 0x3, 9, desc=overwritten)
    await ClockCycles(dut.clk_i, 2 * size + 20)
    assert len(bench.overflows) == 1, "an overwritten read must overflow once"
    check_overflow(bench.overflows[0], frames_of(bench)[0][0][0], overwritten)
    dut._log.info("overwritten read flagged with its descriptor %s", bench.overflows[0][1])
    drive.kill()
    dut.sample_valid_i.value = 0
    await ClockCycles(dut.clk_i, 8)

    # One antenna, only the last vector missing, and the next frame taken in the clock of that read
    bench.overflows.clear()
    bench.beats.clear()
    now = int(dut.now_time_o.value)
    tail = frame_desc(now - size + 2, 11, kind=2, symbol=3, ant_use=1)
    after = frame_desc(now + 5, 12, kind=1, symbol=0, slot=1, ant_use=1)
    await request(bench, now - size + 2, n, 0x1, 11, desc=tail)
    await request(bench, now + 5, n, 0x1, 12, desc=after)
    await ClockCycles(dut.clk_i, 2 * size + 20)
    frames = frames_of(bench)
    assert len(frames) == 2 and frames[1][0][0] == frames[0][-1][0] + 1, "the frames must run back to back"
    assert len(bench.overflows) == 2, f"{len(bench.overflows)} overflows, expected one per frame"
    check_overflow(bench.overflows[0], frames[0][-1][0], tail)
    check_overflow(bench.overflows[1], frames[1][0][0], after)
    dut._log.info("back-to-back overflows keep their own descriptors (burst ids %d and %d)",
                  bench.overflows[0][1]["burst_id"], bench.overflows[1][1]["burst_id"])


async def cut_after_beats(bench, beats, cut):
    """Pulse a cut in the clock after the frame's beat count has reached `beats`."""
    dut = bench.dut
    seen = 0
    while seen < beats:
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if dut.beat_valid_o.value:
            beat = unpack(BEAT_FIELDS, int(dut.beat_o.value))
            seen = 1 if beat["first"] else seen + 1
    await FallingEdge(dut.clk_i)
    dut.cut_valid_i.value = 1
    dut.cut_i.value = pack(CUT_FIELDS, cut)
    await FallingEdge(dut.clk_i)
    dut.cut_valid_i.value = 0


# The cut is sampled one clock after the watched beat and stops the read of the clock after that,
# whose beat leaves two clocks later. A stop therefore keeps `watched + 3` beats.
CUT_LAG = 3


async def read_across_cut(bench, n, label, desc, cut, watched, stopped, follow=None):
    """Read one frame with a cut after `watched` beats and check where it ends.

    A `follow` request is raised while the frame runs and waits for the ring's ready.
    """
    dut = bench.dut
    size = 1 << n
    whole = size * bin(bench.mask).count("1")
    bench.beats.clear()
    bench.descs.clear()
    start = int(dut.now_time_o.value) - 300
    desc = dict(desc)
    desc = frame_desc(start, desc.pop("burst_id"), **desc)
    cutter = cocotb.start_soon(cut_after_beats(bench, watched, cut))
    await request(bench, start, n, bench.mask, desc["burst_id"], desc=desc)
    if follow is not None:
        follow = dict(follow)
        burst_id = follow.pop("burst_id")
        await request(bench, start + size + 8, n, bench.mask, burst_id,
                      desc=frame_desc(start + size + 8, burst_id, **follow))
    await ClockCycles(dut.clk_i, 2 * whole + 40)
    cutter.cancel()
    frames = frames_of(bench)
    kept = len(frames[0])
    if stopped:
        assert kept == watched + CUT_LAG, f"{label}: {kept} beats, expected {watched + CUT_LAG}"
        assert not any(beat["last"] for _, beat in frames[0]), f"{label}: a stopped frame has no last beat"
    else:
        assert kept == whole and frames[0][-1][1]["last"], f"{label}: {kept} beats, expected the whole frame"
    if follow is not None:
        assert len(frames) == 2 and len(frames[1]) == whole, f"{label}: the next frame must run whole"
        gap = frames[1][0][0] - frames[0][-1][0]
        assert gap >= (2 if stopped else 1), f"{label}: next frame {gap} clocks after the last beat"
    dut._log.info("%s: %d of %d beats read", label, kept, whole)
    return frames


async def start_cut_bench(dut, n):
    """Bench with a noise stream well ahead of the reads."""
    bench = Bench(dut)
    await bench.start([slot(n, mask=bench.mask)] * 4)
    first = 200
    burst = Burst(first, 9000, 21, noise_rms=600.0)
    drive = cocotb.start_soon(bench.drive(burst))
    while bench.sent_time is None or bench.sent_time < first + 400:
        await RisingEdge(dut.clk_i)
    return bench, drive


async def stop_cut_bench(dut, bench, drive):
    assert not bench.overflows, "no frame may overflow here"
    drive.kill()
    dut.sample_valid_i.value = 0
    await ClockCycles(dut.clk_i, 8)


@cocotb.test()
async def test_frames_beyond_cut(dut):
    """Live data frames beyond a cut stop at the ring whether stored, fallback or emitting, except in their last vector."""
    n = 7
    size = 1 << n
    bench, drive = await start_cut_bench(dut, n)
    lanes = bin(bench.mask).count("1")
    whole = size * lanes
    lag = CUT_LAG

    async def run(label, desc, cut, watched, stopped, follow=None):
        return await read_across_cut(bench, n, label, desc, cut, watched, stopped, follow)

    # The ring keeps a cut until it takes a frame of another burst, so every case uses its own burst
    data = dict(kind=2, symbol=6, ant_frame=bench.mask, ant_use=bench.mask)
    ids = iter(range(20, 60))

    def case(**fields):
        return dict(data, burst_id=next(ids), **fields)

    def cut_of(desc, **fields):
        return dict(dict(burst_id=desc["burst_id"], last_valid=5), **fields)

    # Stored live pass, fallback burst and an emitting burst all stop mid-frame
    frame = case(emit=0)
    await run("stored frame", frame, cut_of(frame), 100, True, follow=case(emit=0))
    frame = case(emit=1, fallback=1)
    await run("fallback frame", frame, cut_of(frame), 200, True)
    frame = case(emit=1)
    await run("emitting frame", frame, cut_of(frame), 37, True)

    # The latest stop keeps every vector but the last, and a cut one beat later is too late
    frame = case(emit=0)
    await run("last beat of the second-last vector", frame, cut_of(frame), whole - lanes - lag, True, follow=case())
    frame = case(emit=0)
    await run("first beat of the last vector", frame, cut_of(frame), whole - lanes - lag + 1, False, follow=case())
    frame = case(emit=1, fallback=1)
    await run("last vector", frame, cut_of(frame), whole - lag - 1, False)

    # Frames the cut keeps, channel-estimation frames, replay frames and other bursts run whole
    frame = case(symbol=5, emit=0)
    await run("symbol at the cut", frame, cut_of(frame), 50, False)
    frame = dict(case(emit=0), kind=0, symbol=0)
    await run("CES1 beyond a cut with none valid", frame, cut_of(frame, none_valid=1), 50, False)
    frame = case(replay=1)
    await run("replay frame", frame, cut_of(frame), 50, False)
    frame = case(emit=0)
    await run("other burst", frame, cut_of(frame, burst_id=frame["burst_id"] + 1), 50, False)

    # A none-valid cut stops every data frame of its burst
    frame = case(symbol=0, emit=1, fallback=1)
    await run("symbol 0 after none valid", frame, cut_of(frame, none_valid=1), 10, True)
    await stop_cut_bench(dut, bench, drive)


@cocotb.test()
async def test_ces_beyond_cut(dut):
    """The CES2 frame of a burst cut with none valid stops at the ring, and the next burst's CES1 follows at once.

    This is a training block cut by a new burst: the new burst locks while the
    ring reads the old burst's CES2 frame, and its CES1 request waits for the
    ring's ready. CES1 frames and CES2 frames of a burst that keeps symbols are
    read whole, and so is a CES2 frame cut in its last vector.
    """
    n = 7
    size = 1 << n
    bench, drive = await start_cut_bench(dut, n)
    lanes = bin(bench.mask).count("1")
    whole = size * lanes
    ids = iter(range(60, 100))

    def ces(kind, **fields):
        return dict(dict(kind=kind, symbol=0, ant_frame=bench.mask, ant_use=bench.mask, burst_id=next(ids)), **fields)

    def none_valid(desc):
        return dict(burst_id=desc["burst_id"], none_valid=1)

    # Stop CES2 early, midway and in the second-last vector, each with the next burst's CES1 behind it
    for label, watched, fields in [
        ("CES2 after its first vector", lanes, dict(emit=1)),
        ("CES2 midway", whole // 2, dict(emit=0)),
        ("CES2 in its second-last vector", whole - lanes - CUT_LAG, dict(emit=1, fallback=1)),
    ]:
        frame = ces(1, **fields)
        frames = await read_across_cut(bench, n, label, frame, none_valid(frame), watched, True,
                                       follow=ces(0, emit=1))
        wait = frames[1][0][0] - frames[0][-1][0]
        assert wait <= 2, f"{label}: the next CES1 started {wait} clocks after the stopped frame's last beat"
        dut._log.info("%s: next CES1 %d clocks after the last beat read", label, wait)

    # CES2 in its last vector, CES1 and a CES2 whose burst keeps symbols run whole
    frame = ces(1, emit=1)
    await read_across_cut(bench, n, "CES2 in its last vector", frame, none_valid(frame),
                          whole - lanes - CUT_LAG + 1, False, follow=ces(0))
    frame = ces(0, emit=1)
    await read_across_cut(bench, n, "CES1 of a burst cut with none valid", frame, none_valid(frame), 50, False,
                          follow=ces(0))
    frame = ces(1, emit=1)
    await read_across_cut(bench, n, "CES2 of a burst that keeps symbols", frame,
                          dict(burst_id=frame["burst_id"], last_valid=3), 50, False)
    frame = ces(1, replay=1)
    await read_across_cut(bench, n, "replay CES2", frame, none_valid(frame), 50, False)
    await stop_cut_bench(dut, bench, drive)


def check_overflow(overflow, beat_cycle, desc):
    """The overflow pulses with the first missing beat and carries the frame's whole descriptor."""
    cycle, seen = overflow
    assert cycle == beat_cycle, f"overflow in cycle {cycle}, first missing beat in cycle {beat_cycle}"
    differ = {name: (seen[name], desc[name]) for name, _ in DESC_FIELDS if seen[name] != desc[name]}
    assert not differ, f"overflow descriptor fields differ (seen, sent): {differ}"


@cocotb.test()
async def test_reset_in_traffic(dut):
    """Reset during an acquisition and a frame, then a request right after release."""
    n = 7
    size = 1 << n
    bench = Bench(dut)
    await bench.start([slot(n, mask=bench.mask)] * 4)
    first = 3000
    start = first + 100
    burst = Burst(first, 100 + 2 * size + 24, 14)
    burst.add_burst(start, n, 5.25, 20.0)

    async def raise_candidate():
        await bench.candidate(start)

    await bench.drive(burst, events={start + 2 * size + 16: raise_candidate})
    assert not bench.results and dut.acq_busy_o.value, "the reset must meet a running acquisition"
    frame = cocotb.start_soon(request(bench, start, n, bench.mask, 4))
    await ClockCycles(dut.clk_i, 20)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    frame.kill()
    dut.req_valid_i.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk_i)
        assert not dut.req_ready_o.value, "ready must stay low in reset"
        assert not dut.beat_valid_o.value and not dut.acq_valid_o.value
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    await RisingEdge(dut.clk_i)
    assert not dut.req_ready_o.value, "ready must stay low in the first clock after reset"
    dut.req_valid_i.value = 0
    bench.results.clear()
    bench.beats.clear()
    await ClockCycles(dut.clk_i, 4 * size)
    assert not bench.results and not bench.estimates, "no result may follow a reset"

    # The ring is empty after reset, so a frame overflows and a new burst is acquired
    bench.overflows.clear()
    await request(bench, start, n, 0x1, 5)
    await ClockCycles(dut.clk_i, size + 20)
    assert bench.overflows, "a read of a vector written before the reset must overflow"
    await acquire_after_reset(dut, bench, n)


async def acquire_after_reset(dut, bench, n):
    size = 1 << n
    first = 7000
    start = first + 100
    burst = Burst(first, 100 + 4 * size, 15)
    burst.add_burst(start, n, -9.75, 20.0)
    vectors = burst.captured(bench.mask)

    async def raise_candidate():
        await bench.candidate(start - 1)

    bench.results.clear()
    await bench.drive(burst, events={start + 2 * size + 16: raise_candidate})
    await ClockCycles(dut.clk_i, 4 * size)
    assert len(bench.results) == 1
    result = bench.results[0][1]
    check_result(dut, bench, vectors, start - 1, n, 16, bench.mask, result)
    assert result["start"] == start and result["locked"]
    dut._log.info("burst after reset acquired at %d", result["start"])
