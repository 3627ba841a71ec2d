"""cocotb tests of hm_fft: the transform and the frame scheduler."""

import os
import random

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

import fft_model

CLOCK_NS = 10
SMALL = os.environ.get("HM_SMALL", "0") == "1"
FULL = os.environ.get("HM_FULL", "0") == "1"
MAX_LOG2 = 9 if SMALL else 11
MAX_LANES = 2 if SMALL else 4
SQNR_BOUND_DB = {"uniform": 60.0, "tone": 60.0, "gauss": 55.0}


def log(message):
    cocotb.log.info(message)


def watched(cycles):
    """Register a test with a hard limit of `cycles` clocks.

    The limits hold the HM_FULL runs too. A transform or scheduler that
    stops moving then fails the test at the limit instead of hanging in a
    wait for idle or for a request.
    """
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


def signed(value, bits):
    value = int(value)
    return value - (1 << bits) if value >> (bits - 1) else value


class Clocked:
    """Clock, cycle counter and reset of the harness."""

    def __init__(self, dut):
        self.dut = dut
        self.cycle = 0
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1

    async def reset(self, cycles=4):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1


def idle_inputs(dut):
    """Drive every input of the harness to a quiet value."""
    for name in (
        "link_done_i",
        "burst_valid_i",
        "burst_id_i",
        "burst_slot_i",
        "burst_start_i",
        "burst_freq_i",
        "burst_emit_i",
        "burst_fallback_i",
        "cut_valid_i",
        "cut_replay_i",
        "cut_burst_i",
        "cut_last_i",
        "cut_none_i",
        "now_time_i",
        "ant_dropped_i",
        "credit_i",
        "chest_valid_i",
        "chest_ready_i",
        "chest_burst_i",
        "req_ready_i",
        "rot_valid_i",
        "rot_first_i",
        "rot_last_i",
        "rot_antenna_i",
        "rot_re_i",
        "rot_im_i",
        "desc_valid_i",
        "desc_slot_i",
        "desc_ant_frame_i",
        "desc_ant_use_i",
        "desc_burst_i",
        "desc_symbol_i",
        "desc_kind_i",
        "desc_first_time_i",
        "desc_replay_i",
        "drop_i",
        "drop_time_i",
        "drop_whole_i",
    ):
        getattr(dut, name).value = 0


def set_slots(dut, slots):
    """Write up to four slots given as dicts of log2, cp, period, mask, symbols."""
    fields = (
        ("slot_log2_i", "log2", 4),
        ("slot_cp_i", "cp", 10),
        ("slot_period_i", "period", 7),
        ("slot_mask_i", "mask", 4),
        ("slot_symbols_i", "symbols", 10),
    )
    for port, key, bits in fields:
        packed = 0
        for index, slot in enumerate(slots):
            packed |= (slot.get(key, 0) & ((1 << bits) - 1)) << (index * bits)
        getattr(dut, port).value = packed


# ---------------------------------------------------------------------------
# Transform
# ---------------------------------------------------------------------------


def make_samples(kind, size, rng):
    """Return one antenna's complex integer input of the given kind."""
    if kind == "uniform":
        return rng.integers(-8192, 8192, size) + 1j * rng.integers(-8192, 8192, size)
    if kind == "tone":
        bin_index = int(rng.integers(1, size))
        t = np.arange(size)
        tone = 8000 * np.exp(2j * np.pi * bin_index * t / size)
        return np.round(tone.real) + 1j * np.round(tone.imag)
    if kind == "gauss":
        re = np.clip(np.round(rng.normal(0, 1400, size)), -8192, 8191)
        im = np.clip(np.round(rng.normal(0, 1400, size)), -8192, 8191)
        return re + 1j * im
    if kind == "small":
        return rng.integers(-3, 4, size) + 1j * rng.integers(-3, 4, size)
    raise ValueError(kind)


class Frame:
    """One transform frame with its stimulus and expected output."""

    def __init__(self, tag, log2, mask, kind, rng, gap=0, slot=0, stop=None):
        self.tag = tag
        self.stop = stop
        self.log2 = log2
        self.size = 1 << log2
        self.mask = mask
        self.antennas = [a for a in range(4) if mask >> a & 1]
        self.kind = kind
        self.gap = gap
        self.slot = slot
        self.samples = [make_samples(kind, self.size, rng) for _ in self.antennas]
        self.expected, self.exponents = fft_model.fft_frame(self.samples)
        self.start_cycle = None

    @property
    def beats(self):
        return self.size * len(self.antennas)

    @property
    def geometry(self):
        return (self.log2, len(self.antennas))


class TransformBench:
    """Drives frames into the transform and checks every bin."""

    def __init__(self, dut, clocked):
        self.dut = dut
        self.clocked = clocked
        self.sent = []
        self.received = []
        self.errors = []
        self.sqnr = {}
        self.slot_log2 = [7, 8, 9, MAX_LOG2]
        self.monitor = cocotb.start_soon(self._monitor())

    async def drive(self, frames):
        dut = self.dut
        previous = None
        for frame in frames:
            # Wait for an empty pipeline before a geometry change
            if previous is not None and previous.geometry != frame.geometry:
                while True:
                    await RisingEdge(dut.clk_i)
                    await ReadOnly()
                    if int(dut.idle_o.value):
                        break
                await FallingEdge(dut.clk_i)

            # Point the frame's slot at its size while no frame refers to it
            if previous is None or previous.geometry != frame.geometry:
                self.slot_log2[frame.slot] = frame.log2
                set_slots(dut, [{"log2": value} for value in self.slot_log2])
            for _ in range(frame.gap):
                await FallingEdge(dut.clk_i)
            lanes = len(frame.antennas)
            for position in range(frame.beats if frame.stop is None else frame.stop):
                vector, lane = divmod(position, lanes)
                value = frame.samples[lane][vector]
                first = position == 0
                dut.rot_valid_i.value = 1
                dut.rot_first_i.value = int(first)
                dut.rot_last_i.value = int(position == frame.beats - 1)
                dut.rot_antenna_i.value = frame.antennas[lane]
                dut.rot_re_i.value = int(value.real) & 0x3FFF
                dut.rot_im_i.value = int(value.imag) & 0x3FFF
                dut.desc_valid_i.value = int(first)
                if first:
                    dut.desc_slot_i.value = frame.slot
                    dut.desc_ant_frame_i.value = frame.mask
                    dut.desc_ant_use_i.value = frame.mask
                    dut.desc_burst_i.value = frame.tag & 0xFF
                    dut.desc_symbol_i.value = frame.tag & 0x3FF
                    # These frames belong to no admitted burst, so they pass as replay frames,
                    # whose combining set the transform keeps as it came
                    dut.desc_replay_i.value = 1
                    frame.start_cycle = self.clocked.cycle
                    self.sent.append(frame)
                await FallingEdge(dut.clk_i)
            dut.rot_valid_i.value = 0
            dut.rot_first_i.value = 0
            dut.rot_last_i.value = 0
            dut.desc_valid_i.value = 0
            # A stopped frame needs one clock without a beat to be dropped
            if frame.stop is not None:
                await FallingEdge(dut.clk_i)
            previous = frame

    async def _monitor(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.out_desc_valid_o.value):
                if not int(dut.bin_first_o.value):
                    self.errors.append("descriptor without a first bin")
                exponent_word = int(dut.out_exponent_o.value)
                current = {
                    "tag": int(dut.out_burst_o.value),
                    "symbol": int(dut.out_symbol_o.value),
                    "exponents": [(exponent_word >> (4 * a)) & 0xF for a in range(4)],
                    "cycle": self.clocked.cycle,
                    "beats": [],
                }
                self.received.append(current)
            if int(dut.bin_valid_o.value):
                if current is None:
                    self.errors.append("bin before any descriptor")
                    continue
                current["beats"].append(
                    (
                        int(dut.bin_index_o.value),
                        int(dut.bin_antenna_o.value),
                        signed(dut.bin_re_o.value, 18),
                        signed(dut.bin_im_o.value, 18),
                        int(dut.bin_first_o.value),
                        int(dut.bin_last_o.value),
                    )
                )

    def check(self, frames):
        """Compare every received frame with the model and NumPy."""
        assert not self.errors, self.errors[:5]
        assert len(self.received) == len(frames), (
            f"{len(self.received)} frames left the transform, {len(frames)} expected"
        )
        for frame, got in zip(frames, self.received):
            name = f"frame {frame.tag} N={frame.size} mask={frame.mask:04b} {frame.kind}"
            assert got["tag"] == frame.tag & 0xFF, f"{name}: descriptor of frame {got['tag']}"
            assert got["symbol"] == frame.tag & 0x3FF, f"{name}: descriptor symbol"
            latency = got["cycle"] - frame.start_cycle
            expected_latency = fft_model.latency(frame.size, len(frame.antennas))
            assert latency == expected_latency, f"{name}: latency {latency}, expected {expected_latency}"
            expected_exponents = [0] * 4
            for lane, antenna in enumerate(frame.antennas):
                expected_exponents[antenna] = frame.exponents[lane]
            assert got["exponents"] == expected_exponents, (
                f"{name}: exponents {got['exponents']}, expected {expected_exponents}"
            )
            beats = got["beats"]
            assert len(beats) == frame.beats, f"{name}: {len(beats)} bins, expected {frame.beats}"
            mismatches = []
            for index, (beat, model) in enumerate(zip(beats, frame.expected)):
                natural, lane, model_re, model_im = model
                want = (natural, frame.antennas[lane], model_re, model_im, int(index == 0),
                        int(index == frame.beats - 1))
                if tuple(beat) != want:
                    mismatches.append((index, beat, want))
            if mismatches:
                shown = "; ".join(f"beat {i} is {b}, model says {w}" for i, b, w in mismatches[:4])
                raise AssertionError(f"{name}: {len(mismatches)} of {frame.beats} beats differ: {shown}")
            self._measure(frame, beats)

    def _measure(self, frame, beats):
        if frame.kind not in SQNR_BOUND_DB:
            return
        lanes = len(frame.antennas)
        for lane, antenna in enumerate(frame.antennas):
            re = np.zeros(frame.size)
            im = np.zeros(frame.size)
            for bin_index, beat_antenna, value_re, value_im, _, _ in beats[lane::lanes]:
                assert beat_antenna == antenna
                re[bin_index] = value_re
                im[bin_index] = value_im
            sqnr = fft_model.sqnr_db(frame.samples[lane], re, im, frame.exponents[lane])
            key = (frame.kind, frame.size)
            self.sqnr[key] = min(sqnr, self.sqnr.get(key, 1e9))
            bound = SQNR_BOUND_DB[frame.kind]
            assert sqnr >= bound, (
                f"frame {frame.tag} N={frame.size} {frame.kind}: SQNR {sqnr:.1f} dB below {bound} dB"
            )

    def report(self):
        for (kind, size), value in sorted(self.sqnr.items()):
            log(f"SQNR {kind:8s} N={size:5d}: {value:6.1f} dB (bound {SQNR_BOUND_DB[kind]} dB)")


async def wait_drained(dut, frames_expected, bench, limit):
    for _ in range(limit):
        await RisingEdge(dut.clk_i)
        if len(bench.received) == frames_expected and int(dut.idle_o.value):
            break
    await ClockCycles(dut.clk_i, 4)


def sweep_sizes():
    """Every size from 128 to the build's largest."""
    return list(range(7, MAX_LOG2 + 1))


async def start(dut):
    clocked = Clocked(dut)
    idle_inputs(dut)
    set_slots(dut, [{"log2": s} for s in (7, 8, 9, MAX_LOG2)])
    await clocked.reset()
    await FallingEdge(dut.clk_i)
    return clocked


def slot_of(log2):
    return log2 % 4


@watched(400_000)
async def transform_sizes_and_antennas(dut):
    """Every size and antenna count, gaps and back to back, against the model."""
    clocked = await start(dut)
    rng = np.random.default_rng(11)
    bench = TransformBench(dut, clocked)
    sizes = sweep_sizes()
    masks = [0b1, 0b11, 0b111, 0b1111][:MAX_LANES]
    if SMALL:
        masks = [0b1, 0b10, 0b11]
    frames = []
    tag = 0
    for log2 in sizes:
        for mask in masks:
            kinds = ("uniform", "tone", "gauss") if FULL else ("uniform", "tone")
            for index, kind in enumerate(kinds):
                gap = 0 if index else int(rng.integers(1, 40))
                frames.append(Frame(tag, log2, mask, kind, rng, gap=gap, slot=slot_of(log2)))
                tag += 1
    log(f"driving {len(frames)} frames, sizes {[1 << s for s in sizes]}, masks {masks}")
    await bench.drive(frames)
    await wait_drained(dut, len(frames), bench, 60000)
    bench.check(frames)
    bench.report()
    log(f"{len(frames)} frames matched the model bit for bit")


@watched(50_000)
async def transform_gaussian_and_small(dut):
    """Gaussian input for the SQNR bound and tiny input for a zero exponent."""
    clocked = await start(dut)
    rng = np.random.default_rng(12)
    bench = TransformBench(dut, clocked)
    frames = []
    tag = 0
    for log2 in sweep_sizes():
        for kind in ("gauss", "small"):
            frames.append(Frame(tag, log2, 0b1, kind, rng, gap=3, slot=slot_of(log2)))
            tag += 1
    log(f"driving {len(frames)} gaussian and small-signal frames")
    await bench.drive(frames)
    await wait_drained(dut, len(frames), bench, 40000)
    bench.check(frames)
    bench.report()


@watched(600_000)
async def transform_geometry_changes(dut):
    """Sizes and antenna sets change between frames, each after idle."""
    clocked = await start(dut)
    rng = np.random.default_rng(13)
    bench = TransformBench(dut, clocked)
    sizes = sweep_sizes()
    masks = [0b1, 0b11, 0b1010, 0b1101, 0b1111] if not SMALL else [0b1, 0b11, 0b10]
    frames = []
    for tag in range(40 if FULL else 10):
        log2 = int(rng.choice(sizes))
        mask = int(rng.choice(masks))
        gap = int(rng.choice([0, 0, 5]))
        frames.append(Frame(tag, log2, mask, "uniform", rng, gap=gap, slot=slot_of(log2)))
        if rng.random() < 0.5:
            frames.append(Frame(tag + 100, log2, mask, "gauss", rng, gap=0, slot=slot_of(log2)))
    log(f"driving {len(frames)} frames with geometry changes")
    await bench.drive(frames)
    await wait_drained(dut, len(frames), bench, 60000)
    bench.check(frames)
    log("geometry changes matched the model")


@watched(20_000)
async def transform_reset_mid_frame(dut):
    """A reset in the middle of traffic drops the frames in flight cleanly."""
    clocked = await start(dut)
    rng = np.random.default_rng(14)
    bench = TransformBench(dut, clocked)
    log2 = 8
    frames = [Frame(tag, log2, 0b11 if MAX_LANES > 1 else 1, "uniform", rng, slot=1) for tag in range(2)]
    driver = cocotb.start_soon(bench.drive(frames))
    await ClockCycles(dut.clk_i, 300)
    driver.cancel()
    idle_inputs(dut)
    log("asserting reset in the middle of the second frame")
    await clocked.reset(3)
    await ReadOnly()
    assert int(dut.idle_o.value) == 1, "transform not idle after reset"
    await FallingEdge(dut.clk_i)
    bench.received.clear()
    bench.errors.clear()
    await ClockCycles(dut.clk_i, 2000)
    assert not bench.received, "bins left the transform after reset without a frame"
    await FallingEdge(dut.clk_i)
    fresh = [Frame(tag, log2, 0b1, "uniform", rng, slot=1) for tag in range(10, 12)]
    await bench.drive(fresh)
    await wait_drained(dut, len(fresh), bench, 4000)
    bench.check(fresh)
    log("frames after the reset matched the model")


@watched(400_000)
async def transform_dropped_frames(dut):
    """Frames stopped short are dropped, and the frames around them match the model."""
    clocked = await start(dut)
    rng = np.random.default_rng(15)
    bench = TransformBench(dut, clocked)
    masks = [0b1, 0b11, 0b1111] if not SMALL else [0b1, 0b11]
    frames = []
    tag = 0
    for log2 in (7, 8, MAX_LOG2) if FULL else (7, 8):
        for mask in masks:
            lanes = bin(mask).count("1")
            beats = lanes << log2
            half = beats // 2
            # Stops around the first stage's delay line and at the ring's latest stop
            for stop in (1, half - 1, half, half + 1, beats - lanes, int(rng.integers(2, beats - 3 * lanes))):
                slot = slot_of(log2)
                frames.append(Frame(tag, log2, mask, "uniform", rng, slot=slot))
                frames.append(Frame(tag + 1, log2, mask, "uniform", rng, slot=slot, stop=stop))
                gap = int(rng.choice([0, 0, 3]))
                frames.append(Frame(tag + 2, log2, mask, "gauss", rng, gap=gap, slot=slot))
                tag += 3
    kept = [frame for frame in frames if frame.stop is None]
    log(f"driving {len(frames)} frames, {len(frames) - len(kept)} of them stopped short")
    await bench.drive(frames)
    await wait_drained(dut, len(kept), bench, 60000)
    assert int(dut.idle_o.value) == 1, "transform not idle after the dropped frames"
    bench.check(kept)
    log("every whole frame matched the model and no bin of a dropped frame left")


class DropRecords:
    """The combining-set rule of the FFT section, Combining set, kept apart from the RTL."""

    def __init__(self):
        self.records = {}
        self.newest = None

    def admit(self, burst_id, drops):
        self.records[burst_id] = {a: (whole, time) for a, (whole, time) in drops.items()}
        self.newest = burst_id

    def raised(self, antenna, time):
        if self.newest is None:
            return
        self.records[self.newest].setdefault(antenna, (False, time))

    def final_use(self, burst_id, first_time, size, ant_frame, ant_use, replay):
        if replay:
            return ant_use
        last = (first_time + size - 1) & TIME_MASK
        assert burst_id in self.records, f"frame of burst {burst_id}, which was never admitted"
        record = self.records[burst_id]
        hits = 0
        for antenna, (whole, time) in record.items():
            if whole or ((last - time) & TIME_MASK) < (1 << 23):
                hits |= 1 << antenna
        amended = ant_frame & ~hits
        return amended if amended else ant_use


class CombiningBench:
    """Frames of N = 128 with drops of hm_ingress raised around them."""

    def __init__(self, dut, clocked, mask):
        self.dut = dut
        self.clocked = clocked
        self.mask = mask
        self.model = DropRecords()
        self.drop = 0
        self.drop_time = [0] * 4
        self.drop_whole = 0
        self.expected = []
        self.outputs = []
        self.finals = []
        self.last_beats = []
        cocotb.start_soon(self._monitor())

    def _drive_drops(self):
        dut = self.dut
        dut.drop_i.value = self.drop
        dut.drop_whole_i.value = self.drop_whole
        dut.drop_time_i.value = sum((t & TIME_MASK) << (24 * a) for a, t in enumerate(self.drop_time))

    def raise_now(self, antenna, time, whole=0):
        """Raise one drop of hm_ingress in this clock, held as a level like its flags."""
        self.drop |= 1 << antenna
        self.drop_time[antenna] = time
        self.drop_whole = (self.drop_whole & ~(1 << antenna)) | (whole << antenna)
        self._drive_drops()
        self.model.raised(antenna, time)

    async def raise_drop(self, antenna, time, whole=0):
        self.raise_now(antenna, time, whole)
        await FallingEdge(self.dut.clk_i)

    async def move_time(self, antenna, time):
        """Change the drop vector of a held drop, which the record must ignore."""
        self.drop_time[antenna] = time
        self._drive_drops()
        await FallingEdge(self.dut.clk_i)

    async def clear_drops(self):
        self.drop = 0
        self.drop_whole = 0
        self._drive_drops()
        await FallingEdge(self.dut.clk_i)

    async def admit(self, burst_id):
        dut = self.dut
        dut.burst_valid_i.value = 1
        dut.burst_id_i.value = burst_id
        held = {a: ((self.drop_whole >> a) & 1, self.drop_time[a]) for a in range(4)
                if (self.drop >> a) & 1 and (self.mask >> a) & 1}
        self.model.admit(burst_id, held)
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 0

    async def retire(self, burst_id):
        """Cut a burst with none valid, so that the scheduler has room for the next one."""
        dut = self.dut
        dut.cut_valid_i.value = 1
        dut.cut_burst_i.value = burst_id
        dut.cut_none_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 0
        await ClockCycles(dut.clk_i, 8)
        await FallingEdge(dut.clk_i)

    async def admit_in_place(self, burst_id, cut_id):
        """Admit a burst in the clock of a none-valid cut of the newest one, which it replaces."""
        dut = self.dut
        dut.cut_valid_i.value = 1
        dut.cut_burst_i.value = cut_id
        dut.cut_none_i.value = 1
        await self.admit(burst_id)
        dut.cut_valid_i.value = 0
        dut.cut_none_i.value = 0

    async def frame(self, burst_id, first_time, ant_use, replay=0, during=None):
        """Drive one frame. `during` runs in the clock of the middle beat, well before the last."""
        dut = self.dut
        antennas = [a for a in range(4) if self.mask >> a & 1]
        beats = 128 * len(antennas)
        for position in range(beats):
            if position == beats // 2 and during is not None:
                during()
            lane = position % len(antennas)
            first = position == 0
            dut.rot_valid_i.value = 1
            dut.rot_first_i.value = int(first)
            dut.rot_last_i.value = int(position == beats - 1)
            dut.rot_antenna_i.value = antennas[lane]
            dut.rot_re_i.value = (position * 7) & 0x3FFF
            dut.rot_im_i.value = (position * 3) & 0x3FFF
            dut.desc_valid_i.value = int(first)
            if first:
                dut.desc_slot_i.value = 0
                dut.desc_ant_frame_i.value = self.mask
                dut.desc_ant_use_i.value = ant_use
                dut.desc_burst_i.value = burst_id
                dut.desc_symbol_i.value = len(self.expected)
                dut.desc_first_time_i.value = first_time & TIME_MASK
                dut.desc_replay_i.value = replay
            await FallingEdge(dut.clk_i)
        dut.rot_valid_i.value = 0
        dut.rot_first_i.value = 0
        dut.rot_last_i.value = 0
        dut.desc_valid_i.value = 0
        self.last_beats.append(self.clocked.cycle - 1)
        want = self.model.final_use(burst_id, first_time, 128, self.mask, ant_use, replay)
        self.expected.append((burst_id, want))
        return want

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.out_desc_valid_o.value):
                self.outputs.append((int(dut.out_burst_o.value), int(dut.out_ant_use_o.value)))
            if int(dut.final_valid_o.value):
                self.finals.append((self.clocked.cycle, int(dut.final_burst_o.value),
                                    int(dut.final_ant_use_o.value)))

    def check(self):
        assert self.outputs == self.expected, f"desc_o sets {self.outputs}, expected {self.expected}"
        assert [(b, u) for _, b, u in self.finals] == self.expected, (
            f"final sets {self.finals}, expected {self.expected}")
        for (cycle, _, _), last in zip(self.finals, self.last_beats):
            assert cycle == last + 2, f"final descriptor in cycle {cycle}, last beat in {last}"


@watched(60_000)
async def transform_combining_set(dut):
    """The combining set of a live frame is taken at its last sample from the drop records."""
    clocked = await start(dut)
    mask = 0b1111 if not SMALL else 0b11
    set_slots(dut, [{"log2": 7, "period": 4, "mask": mask, "symbols": 4}] * 4)
    ants = [a for a in range(4) if mask >> a & 1]
    bench = CombiningBench(dut, clocked, mask)
    period = 136
    base = 1000

    def first(m, start=base):
        return start + m * period

    def last(m, start=base):
        return first(m, start) + 127

    # Burst 8: a drop whose vector lies after frame 0 leaves frame 0 whole, even when the
    # request already left the antenna out, and removes it from frame 1 on
    await bench.admit(8)
    await bench.raise_drop(ants[0], last(0) + 50)
    use0 = await bench.frame(8, first(0), mask & ~(1 << ants[0]))
    assert use0 == mask

    # A drop raised inside frame 1 at its last vector leaves it, one a vector later does not
    def inside_frame_1():
        bench.raise_now(ants[1], last(1))
        if len(ants) > 2:
            bench.raise_now(ants[2], last(1) + 1)
    await bench.frame(8, first(1), mask, during=inside_frame_1)
    if len(ants) > 2:
        await bench.frame(8, first(2), mask)

    # Every antenna gone keeps the requested set, and a replay frame keeps its own
    def last_antenna():
        bench.raise_now(ants[-1], last(3) - 60)
    await bench.frame(8, first(3), 1 << ants[-1], during=last_antenna)
    await bench.frame(8, first(1), 1 << ants[0], replay=1)

    # Burst 9: an antenna late at the burst start leaves every frame whatever its vector, and a
    # held drop keeps its first vector when hm_ingress moves it
    await bench.clear_drops()
    await bench.raise_drop(ants[1], base + 100_000, whole=1)
    start9 = base + 5000
    await bench.admit(9)
    await bench.raise_drop(ants[0], last(0, start9) + 10)
    await bench.move_time(ants[0], last(0, start9) - 60)
    await bench.frame(9, first(0, start9), mask)
    await bench.frame(9, first(1, start9), mask)

    # Burst 10 admitted: later drops go to it alone, not to burst 9's frames still in flight
    await bench.clear_drops()
    await bench.retire(8)
    await bench.admit(10)
    await bench.raise_drop(ants[-1], last(1, start9) - 20)
    await bench.frame(9, first(1, start9), mask)
    await bench.frame(10, first(1, start9), mask)

    # Let the last frame leave the transform
    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if len(bench.outputs) == len(bench.expected):
            break
    await ClockCycles(dut.clk_i, 4)
    bench.check()
    for (burst_id, want) in bench.expected:
        log(f"burst {burst_id}: combining set {want:04b}")
    log(f"{len(bench.expected)} frames with the set taken at their last sample")


@watched(60_000)
async def transform_drop_records_held(dut):
    """The head burst keeps its drop record while the later bursts of the queue pile up."""
    clocked = await start(dut)
    mask = 0b1111 if not SMALL else 0b11
    set_slots(dut, [{"log2": 7, "period": 4, "mask": mask, "symbols": 4}] * 4)
    ants = [a for a in range(4) if mask >> a & 1]
    bench = CombiningBench(dut, clocked, mask)
    period = 136
    spacing = 4000
    head = 20

    def first(burst_id, m):
        return 1000 + (burst_id - head) * spacing + m * period

    def last(burst_id, m):
        return first(burst_id, m) + 127

    # Admit the head with a drop before its first frame's end, then five more bursts without
    # one, so that the scheduler holds six bursts with the head unserved
    await bench.admit(head)
    await bench.raise_drop(ants[0], last(head, 0) - 40)
    await bench.clear_drops()
    waiting = list(range(head + 1, head + 6))
    for burst_id in waiting:
        await bench.admit(burst_id)
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
    log(f"bursts {head} to {waiting[-1]} wait, the head holds a drop of antenna {ants[0]}")

    # Replace the newest burst again and again, so the waiting ids span far more than eight
    newest = waiting[-1]
    for burst_id in range(newest + 1, newest + 12):
        await bench.admit_in_place(burst_id, newest)
        newest = burst_id
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
    log(f"newest burst replaced up to {newest}, waiting ids span {newest - head + 1}")

    # The newest burst takes a drop of its own
    await bench.raise_drop(ants[-1], last(newest, 0) - 10)
    await bench.clear_drops()

    # Frames of the head first, then of waiting bursts in admission order
    use = await bench.frame(head, first(head, 0), mask)
    assert use == mask & ~(1 << ants[0]), f"head burst set {use:04b}"
    await bench.frame(head, first(head, 1), mask)
    await bench.frame(head + 1, first(head + 1, 0), mask)
    await bench.frame(head + 4, first(head + 4, 0), mask)
    use = await bench.frame(newest, first(newest, 0), mask)
    assert use == mask & ~(1 << ants[-1]), f"newest burst set {use:04b}"

    for _ in range(2000):
        await RisingEdge(dut.clk_i)
        if len(bench.outputs) == len(bench.expected):
            break
    await ClockCycles(dut.clk_i, 4)
    bench.check()
    for (burst_id, want) in bench.expected:
        log(f"burst {burst_id}: combining set {want:04b}")
    log(f"{len(bench.expected)} frames with the set of their own burst's record")


# ---------------------------------------------------------------------------
# Frame scheduler
# ---------------------------------------------------------------------------

KIND_CES1, KIND_CES2, KIND_DATA = 0, 1, 2
WINDOW_ADVANCE = 4
TIME_MASK = (1 << 24) - 1


class Request:
    """One frame request as seen at the port."""

    def __init__(self, dut, raised, taken):
        self.raised = raised
        self.taken = taken
        self.first = int(dut.req_first_o.value)
        self.skip = int(dut.req_skip_o.value)
        self.log2 = int(dut.req_log2_o.value)
        self.mask = int(dut.req_mask_o.value)
        self.burst = int(dut.req_burst_o.value)
        self.slot = int(dut.req_slot_o.value)
        self.kind = int(dut.req_kind_o.value)
        self.symbol = int(dut.req_symbol_o.value)
        self.last_symbol = int(dut.req_last_symbol_o.value)
        self.emit = int(dut.req_emit_o.value)
        self.fallback = int(dut.req_fallback_o.value)
        self.ant_frame = int(dut.req_ant_frame_o.value)
        self.ant_use = int(dut.req_ant_use_o.value)
        self.first_time = int(dut.req_first_time_o.value)
        self.freq = int(dut.req_freq_o.value)

    @property
    def lanes(self):
        return bin(self.mask).count("1")


class SchedBench:
    """Plays hm_acq, hm_nco, hm_chest and hm_eq around the scheduler.

    The input ring gets one vector every `period` clocks. Every request taken
    becomes one frame of random beats into the transform, and every frame
    that leaves the transform returns its credit after `credit_delay` clocks
    unless credits are held.
    """

    def __init__(self, dut, clocked, period=4, time_base=0, credit_delay=20):
        self.dut = dut
        self.clocked = clocked
        self.period = period
        self.time_base = time_base
        self.credit_delay = credit_delay
        self.hold_credits = False
        self.ready_probability = 1.0
        self.rng = random.Random(5)
        self.requests = []
        self.frames_done = []
        self.frames_started = []
        self.frames_entered = []
        self.descs_out = []
        self.pending_credits = []
        self.feed_queue = []
        self.raised_at = None
        self.flush = False
        self.chest_valid = 0
        self.chest_ready = 0
        self.chest_burst = 0
        dut.link_done_i.value = 1
        cocotb.start_soon(self._drive())
        cocotb.start_soon(self._watch())

    def now_time(self, cycle):
        return (self.time_base + cycle // self.period) & TIME_MASK

    def first_cycle_at(self, vector):
        """First cycle whose now_time reaches `vector` (no wrap in tests)."""
        return max(0, (vector - self.time_base) * self.period)

    async def _drive(self):
        dut = self.dut
        beats = []
        while True:
            await FallingEdge(dut.clk_i)
            cycle = self.clocked.cycle
            dut.now_time_i.value = self.now_time(cycle)
            dut.req_ready_i.value = int(self.rng.random() < self.ready_probability)

            # Return credits
            credit = 0
            if not self.hold_credits and self.pending_credits and self.pending_credits[0] <= cycle:
                self.pending_credits.pop(0)
                credit = 1
            dut.credit_i.value = credit

            # Feed frames into the transform
            if self.flush:
                beats.clear()
                self.feed_queue.clear()
                self.pending_credits.clear()
                self.flush = False
            if not beats and self.feed_queue and self.feed_queue[0][0] <= cycle:
                _, request = self.feed_queue.pop(0)
                antennas = [a for a in range(4) if request.mask >> a & 1]
                total = len(antennas) << request.log2
                for position in range(total):
                    beats.append((position, total, antennas[position % len(antennas)], request))
            if beats:
                position, total, antenna, request = beats.pop(0)
                first = position == 0
                dut.rot_valid_i.value = 1
                dut.rot_first_i.value = int(first)
                dut.rot_last_i.value = int(position == total - 1)
                dut.rot_antenna_i.value = antenna
                dut.rot_re_i.value = self.rng.randrange(1 << 14)
                dut.rot_im_i.value = self.rng.randrange(1 << 14)
                dut.desc_valid_i.value = int(first)
                dut.desc_slot_i.value = request.slot
                dut.desc_ant_frame_i.value = request.ant_frame
                dut.desc_ant_use_i.value = request.ant_use
                dut.desc_burst_i.value = request.burst
                dut.desc_symbol_i.value = request.symbol
                dut.desc_kind_i.value = request.kind
                if first:
                    self.frames_started.append((cycle, request))
                if position == total - 1:
                    self.frames_entered.append((cycle, request))
            else:
                dut.rot_valid_i.value = 0
                dut.rot_first_i.value = 0
                dut.rot_last_i.value = 0
                dut.desc_valid_i.value = 0

    async def _watch(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            cycle = self.clocked.cycle
            if int(dut.req_valid_o.value):
                if self.raised_at is None:
                    self.raised_at = cycle
                if int(dut.req_ready_i.value):
                    request = Request(dut, self.raised_at, cycle)
                    self.requests.append(request)
                    self.feed_queue.append((cycle + 3, request))
                    self.raised_at = None
            if int(dut.out_desc_valid_o.value):
                self.descs_out.append((cycle, int(dut.out_burst_o.value), int(dut.out_kind_o.value),
                                       int(dut.out_symbol_o.value)))
            if int(dut.bin_valid_o.value) and int(dut.bin_last_o.value):
                self.frames_done.append(cycle)
                self.pending_credits.append(cycle + self.credit_delay)

    async def admit(self, burst_id, slot, start, freq=0x1234567, emit=1, fallback=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 1
        dut.burst_id_i.value = burst_id
        dut.burst_slot_i.value = slot
        dut.burst_start_i.value = start & TIME_MASK
        dut.burst_freq_i.value = freq
        dut.burst_emit_i.value = emit
        dut.burst_fallback_i.value = fallback
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 0

    async def cut(self, burst_id, last_valid=0, none_valid=0, replay=0):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 1
        dut.cut_burst_i.value = burst_id
        dut.cut_last_i.value = last_valid
        dut.cut_none_i.value = none_valid
        dut.cut_replay_i.value = replay
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 0

    def chest(self, bank, burst_id, ready=1, valid=0):
        """Show a bank; `valid` alone lets the scheduler time the pass itself."""
        self.chest_valid = (self.chest_valid & ~(1 << bank)) | (valid << bank)
        self.chest_ready = (self.chest_ready & ~(1 << bank)) | (ready << bank)
        self.chest_burst = (self.chest_burst & ~(0xFF << (8 * bank))) | (burst_id << (8 * bank))
        self.dut.chest_valid_i.value = self.chest_valid
        self.dut.chest_ready_i.value = self.chest_ready
        self.dut.chest_burst_i.value = self.chest_burst

    async def wait_requests(self, count, limit):
        for _ in range(limit):
            if len(self.requests) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"only {len(self.requests)} of {count} requests after {limit} clocks")


def frame_first(start, log2, cp, m):
    size = 1 << log2
    return (start + 2 * size + m * (size + cp) + cp - WINDOW_ADVANCE) & TIME_MASK


def check_fields(request, burst_id, slot_cfg, start, m, freq=0x1234567, use=None):
    """Compare every request field with the rule for frame m."""
    size_log2 = slot_cfg["log2"]
    cp = slot_cfg["cp"]
    symbols = slot_cfg["symbols"]
    mask = slot_cfg["mask"]
    use = mask if use is None else use
    first = frame_first(start, size_log2, cp, m)
    kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
    expected = {
        "first": first,
        "first_time": first,
        "skip": cp - WINDOW_ADVANCE if m == 0 else cp,
        "log2": size_log2,
        "mask": mask,
        "ant_frame": mask,
        "ant_use": use,
        "burst": burst_id,
        "kind": kind,
        "symbol": m - 2 if m >= 2 else 0,
        "last_symbol": int(m == symbols + 1),
        "freq": freq,
        "emit": 1,
        "fallback": 0,
    }
    for key, value in expected.items():
        got = getattr(request, key)
        assert got == value, f"burst {burst_id} frame {m}: {key} is {got}, expected {value}"


def check_timing(bench, request, slot_cfg, strict):
    """Check the just-in-time rule for one request.

    The request must not rise before the rule holds plus the three clocks
    of evaluation, the reads must never pass the ring's write pointer, and a
    frame that only waited for time must rise within five clocks.
    """
    size = 1 << slot_cfg["log2"]
    lead = fft_model.start_lead(size, request.lanes, bench.period)
    threshold = request.first + size - 1 - lead
    ready_cycle = bench.first_cycle_at(threshold)
    assert request.raised >= ready_cycle + 3, (
        f"frame at {request.first} raised at {request.raised}, rule holds from {ready_cycle}"
    )
    for vector in range(size):
        read_cycle = request.taken + 1 + vector * request.lanes
        assert bench.now_time(read_cycle) >= request.first + vector, (
            f"frame at {request.first}: vector {vector} read at {read_cycle} before it arrived"
        )
    if strict:
        assert request.raised <= ready_cycle + 5, (
            f"frame at {request.first} raised at {request.raised}, rule held from {ready_cycle}"
        )


SCHED_SLOTS = [
    {"log2": 8, "cp": 32, "period": 4, "mask": 0b1111, "symbols": 6},
    {"log2": 7, "cp": 16, "period": 4, "mask": 0b0011, "symbols": 10},
    {"log2": 9, "cp": 40, "period": 5, "mask": 0b0111, "symbols": 3},
    {"log2": 7, "cp": 9, "period": 3, "mask": 0b0001, "symbols": 4},
]


def sched_slots():
    slots = [dict(slot) for slot in SCHED_SLOTS]
    if SMALL:
        for slot in slots:
            slot["mask"] &= 0b11
            slot["log2"] = min(slot["log2"], MAX_LOG2)
            if slot["period"] < bin(slot["mask"]).count("1"):
                slot["period"] = 4
    return slots


async def sched_start(dut, **kwargs):
    clocked = Clocked(dut)
    idle_inputs(dut)
    slots = sched_slots()
    set_slots(dut, slots)
    await clocked.reset()
    bench = SchedBench(dut, clocked, **kwargs)
    return clocked, bench, slots


@watched(300_000)
async def sched_just_in_time(dut):
    """Frames start by the just-in-time rule, with a backlog and a drop."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    bench.chest(0, 3)
    for slot_index in (0, 3):
        slot = slots[slot_index]
        bench.period = slot["period"]
        bench.time_base = 0
        bench.requests.clear()
        start = clocked.cycle // bench.period + 40
        burst_id = 3
        log(f"burst in slot {slot_index}: N={1 << slot['log2']} R={slot['period']} from time {start}")
        await bench.admit(burst_id, slot_index, start)
        frames = slot["symbols"] + 2
        await bench.wait_requests(frames, 200000)
        for m, request in enumerate(bench.requests):
            check_fields(request, burst_id, slot, start, m)
            check_timing(bench, request, slot, strict=m not in (2,))
        await ClockCycles(dut.clk_i, 200)
        assert len(bench.requests) == frames, "extra request after the last symbol"
        log(f"{frames} frames met the start rule")
        await ClockCycles(dut.clk_i, 20000)

    # Backlog: the burst started long ago, so frames follow each other
    slot = slots[1]
    bench.period = slot["period"]
    bench.requests.clear()
    start = (clocked.cycle // bench.period) - 3000
    log("backlog burst: every frame is already late")
    await bench.admit(4, 1, start)
    bench.chest(1, 4)
    await bench.wait_requests(slot["symbols"] + 2, 100000)
    for m, request in enumerate(bench.requests):
        check_fields(request, 4, slot, start, m)
        check_timing(bench, request, slot, strict=False)
    gaps = [b.raised - a.taken for a, b in zip(bench.requests, bench.requests[1:])]
    log(f"backlog request gaps after credits: {gaps}")
    await ClockCycles(dut.clk_i, 20000)

    # Antenna dropped in mid burst
    if MAX_LANES > 1:
        slot = slots[0]
        bench.period = slot["period"]
        bench.requests.clear()
        start = clocked.cycle // bench.period + 10
        await bench.admit(5, 0, start)
        bench.chest(0, 5)
        await bench.wait_requests(3, 100000)
        dut.ant_dropped_i.value = 0b0100
        log("antenna 2 dropped after the third request")
        await bench.wait_requests(slot["symbols"] + 2, 200000)
        for m, request in enumerate(bench.requests):
            use = slot["mask"] if m < 3 else slot["mask"] & ~0b0100
            check_fields(request, 5, slot, start, m, use=use)
            check_timing(bench, request, slot, strict=False)
        log("requests after the drop keep the antenna's lane and leave it out of combining")
        dut.ant_dropped_i.value = 0


@watched(30_000)
async def sched_credits(dut):
    """Three credits, no request without one, one request per returned credit."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    bench.hold_credits = True
    slot = slots[1]
    start = clocked.cycle // 4 - 5000
    bench.chest(0, 9)
    await bench.admit(9, 1, start)
    await bench.wait_requests(3, 5000)
    await ClockCycles(dut.clk_i, 3000)
    assert len(bench.requests) == 3, f"{len(bench.requests)} requests with three credits"
    log("three requests, then starved")
    for expected in range(4, slot["symbols"] + 3):
        await FallingEdge(dut.clk_i)
        dut.credit_i.value = 1
        returned = clocked.cycle
        await FallingEdge(dut.clk_i)
        dut.credit_i.value = 0
        await bench.wait_requests(expected, 200)
        delay = bench.requests[-1].raised - returned
        assert delay <= 6, f"request {expected} raised {delay} clocks after its credit"
        await ClockCycles(dut.clk_i, 500)
        assert len(bench.requests) == expected, "request without a credit"
    log("every returned credit released exactly one request")


@watched(20_000)
async def sched_chest_wait(dut):
    """The first data frame waits for its burst's channel estimate."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    start = clocked.cycle // 4 - 5000
    await bench.admit(21, 1, start)
    await bench.wait_requests(2, 2000)
    bench.chest(0, 20)
    bench.chest(1, 21, ready=0)
    await ClockCycles(dut.clk_i, 2000)
    assert len(bench.requests) == 2, "data frame started without its channel estimate"
    log("CES1 and CES2 issued, data frame waits")
    bench.chest(1, 21)
    waited = clocked.cycle
    await bench.wait_requests(3, 200)
    assert bench.requests[2].raised - waited <= 6
    assert bench.requests[2].kind == KIND_DATA and bench.requests[2].symbol == 0
    log("data frame issued once bank 1 held the burst")


# Clocks from CES2's last beat, beyond N, before the first data frame may start
CHEST_WAIT = 112


@watched(30_000)
async def sched_chest_early(dut):
    """The first data frame starts N + 112 clocks after CES2 entered, unless an older pass is open."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    slot = slots[1]
    size = 1 << slot["log2"]

    # Own bank filling, other bank ready: the scheduler times the pass
    bench.chest(0, 20, valid=1)
    bench.chest(1, 21, ready=0, valid=1)
    await bench.admit(21, 1, clocked.cycle // 4 - 5000)
    await bench.wait_requests(3, 4000)
    entered = [cycle for cycle, request in bench.frames_entered if request.kind == KIND_CES2][0]
    raised = bench.requests[2].raised
    log(f"CES2 entered at {entered}, first data frame raised at {raised}")
    assert bench.requests[2].kind == KIND_DATA and bench.requests[2].symbol == 0
    assert raised >= entered + size + CHEST_WAIT + 3, "data frame raised before the pass could end"
    assert raised <= entered + size + CHEST_WAIT + 8, "data frame held after the pass time"
    bench.chest(1, 21, valid=1)
    await bench.wait_requests(slot["symbols"] + 2, 40_000)

    # An older bank still in its pass: wait for the ready bank instead
    bench.requests.clear()
    bench.frames_entered.clear()
    bench.chest(0, 22, ready=0, valid=1)
    bench.chest(1, 21, ready=0, valid=1)
    await bench.admit(22, 1, clocked.cycle // 4 - 5000)
    await bench.wait_requests(2, 4000)
    await ClockCycles(dut.clk_i, 4 * size + CHEST_WAIT + 500)
    assert len(bench.requests) == 2, "data frame started while an older pass was open"
    log("first data frame waits while bank 1 holds an older burst in its pass")
    bench.chest(0, 22, valid=1)
    waited = clocked.cycle
    await bench.wait_requests(3, 200)
    assert bench.requests[2].raised - waited <= 6
    log("first data frame issued once bank 0 was ready")


@watched(200_000)
async def sched_cut(dut):
    """A cut limits the burst; none_valid stops it; foreign cuts are ignored."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    slot = slots[1]
    bench.chest(0, 30)
    bench.chest(1, 31)
    start = clocked.cycle // 4 + 10
    await bench.admit(30, 1, start)
    await bench.wait_requests(4, 20000)
    await bench.cut(77, last_valid=0)
    await bench.cut(30, last_valid=0, replay=1)
    await bench.cut(30, last_valid=4)
    await ClockCycles(dut.clk_i, 20000)
    symbols = [r.symbol for r in bench.requests if r.kind == KIND_DATA]
    assert symbols == [0, 1, 2, 3, 4], f"cut at 4 gave data symbols {symbols}"
    log("cut at last_valid 4 stopped after data symbol 4")

    bench.requests.clear()
    start = clocked.cycle // 4 + 10
    await bench.admit(31, 1, start)
    await bench.wait_requests(1, 20000)
    await bench.cut(31, none_valid=1)
    await ClockCycles(dut.clk_i, 20000)
    assert len(bench.requests) <= 2, f"{len(bench.requests)} requests after none_valid"
    log(f"none_valid stopped the burst after {len(bench.requests)} request(s)")

    bench.requests.clear()
    start = clocked.cycle // 4 + 10
    await bench.admit(32, 1, start)
    bench.chest(0, 32)
    await bench.wait_requests(slot["symbols"] + 2, 100000)
    log("a later burst runs whole after the cuts")


# Clocks from a cut to the first bin of a frame below which the transform no longer cancels it
CANCEL_LEAD = 3

# Clocks from an admission to the burst's lead quotient, and from the last start condition to the request
DIVIDER_CLOCKS = 26
RAISE_CLOCKS = 8


async def cut_at(bench, burst_id, cycle, **kwargs):
    """Raise a cut in bench cycle `cycle`, the clock whose edge samples it being the next one."""
    while bench.clocked.cycle < cycle:
        await FallingEdge(bench.dut.clk_i)
    assert bench.clocked.cycle == cycle, f"cut for cycle {cycle} came at {bench.clocked.cycle}"
    dut = bench.dut
    dut.cut_valid_i.value = 1
    dut.cut_burst_i.value = burst_id
    dut.cut_last_i.value = kwargs.get("last_valid", 0)
    dut.cut_none_i.value = kwargs.get("none_valid", 0)
    dut.cut_replay_i.value = 0
    await FallingEdge(dut.clk_i)
    dut.cut_valid_i.value = 0


@watched(200_000)
async def sched_cut_last_vector(dut):
    """A cut that the input ring can no longer stop cancels the data frame at the transform output.

    The three live credits are held by CES1, CES2 and data frame 0 of a
    late burst. A cut naming no valid symbol then lands in the last
    vector of data frame 0, after its last beat, and in the last clock
    that still cancels it. The frame leaves no bin and no descriptor, its
    credit comes back to the scheduler as its output would start, and the
    next burst's CES1 is requested on that credit while the other two stay
    held. A cut one clock later leaves the frame whole, so that the next
    CES1 waits for a credit from hm_eq.
    """
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    slot = slots[1]
    size = 1 << slot["log2"]
    lanes = bin(slot["mask"]).count("1")
    beats = size * lanes
    delay = fft_model.latency(size, lanes)
    lead = delay - (size - 1) * lanes
    cases = [
        ("in the last vector", beats - lanes + 1, True),
        ("after the last beat", beats + 1, True),
        ("in the last clock that cancels", delay - CANCEL_LEAD, True),
        ("one clock too late", delay - CANCEL_LEAD + 1, False),
    ]
    burst_id = 100
    for label, offset, cancelled in cases:
        old, new = burst_id, burst_id + 1
        burst_id += 2
        bench.hold_credits = True
        bench.requests.clear()
        bench.frames_started.clear()
        bench.descs_out.clear()
        bench.chest(0, old)
        await bench.admit(old, 1, clocked.cycle // 4 - 5000)
        await bench.wait_requests(3, 5000)
        assert [r.kind for r in bench.requests] == [KIND_CES1, KIND_CES2, KIND_DATA], "three live frames expected"
        while not any(r.kind == KIND_DATA for _, r in bench.frames_started):
            await RisingEdge(dut.clk_i)
        first_beat = next(c for c, r in bench.frames_started if r.kind == KIND_DATA)
        assert int(dut.u_sched.live_held_q.value) == 3, "the live credits are not all held"

        # Cut the old burst before its first data symbol, and admit the new burst behind it
        cut_cycle = first_beat + offset
        await cut_at(bench, old, cut_cycle, none_valid=1)
        admitted = clocked.cycle + 1
        await bench.admit(new, 1, clocked.cycle // 4 - 5000)
        returned = None
        for _ in range(delay + 40):
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if returned is None and int(dut.u_sched.live_held_q.value) < 3:
                returned = clocked.cycle
        await FallingEdge(dut.clk_i)
        left = [d for d in bench.descs_out if d[1] == old and d[2] == KIND_DATA]
        raised = next((r.raised for r in bench.requests if r.burst == new), None)
        log(f"cut {label} ({offset} clocks after the first beat, first bin due at {delay}): data frame "
            f"{'left' if left else 'cancelled'}, credit back {None if returned is None else returned - cut_cycle} "
            f"and next CES1 raised {None if raised is None else raised - cut_cycle} clocks after the cut")
        if cancelled:
            assert not left, f"cut {label}: the data frame beyond the cut left the transform"
            assert returned is not None and returned - cut_cycle <= lead + CANCEL_LEAD + 2, (
                f"cut {label}: the cancelled frame's credit came back at {returned}, cut at {cut_cycle}")
            assert raised is not None and raised - max(returned, admitted + DIVIDER_CLOCKS) <= RAISE_CLOCKS, (
                f"cut {label}: the next CES1 was not raised on the returned credit")
        else:
            assert len(left) == 1, f"cut {label}: the data frame did not leave whole"
            assert returned is None and raised is None, (
                f"cut {label}: a credit came back without hm_eq and the next CES1 took it")
            frame_bins = [c for c in bench.frames_done if c >= left[0][0]]
            assert frame_bins and frame_bins[0] - left[0][0] == beats - 1, "the uncancelled frame lost bins"

        # Stop the new burst, return the credits of the frames that left (hm_eq discards the
        # uncancelled data frame and returns its credit too) and check the counts
        await bench.cut(new, none_valid=1)
        await ClockCycles(dut.clk_i, 2000)
        bench.hold_credits = False
        await ClockCycles(dut.clk_i, 450)
        await ReadOnly()
        assert int(dut.u_sched.live_held_q.value) == 0, "live credits still held after the case"
        assert int(dut.u_sched.credits_q.value) == 5, "credits lost in the case"
        assert int(dut.u_sched.flight_q.value) == 0 and int(dut.idle_o.value) == 1, "frames left in flight"
        await FallingEdge(dut.clk_i)
    log("every frame beyond a cut that the ring could not stop was cancelled with its credit returned")


@watched(50_000)
async def sched_two_bursts(dut):
    """Two bursts alive: the old one's frames first, then the new one's."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    slot = slots[1]
    bench.chest(0, 40)
    bench.chest(1, 41)
    start_old = clocked.cycle // 4 + 10
    await bench.admit(40, 1, start_old)
    await bench.wait_requests(3, 20000)
    size = 1 << slot["log2"]
    start_new = start_old + 2 * size + 6 * (size + slot["cp"])
    await bench.admit(41, 1, start_new)
    await bench.cut(40, last_valid=3)
    await bench.wait_requests(6 + slot["symbols"] + 2, 200000)
    order = [(r.burst, r.kind, r.symbol) for r in bench.requests]
    old = [o for o in order if o[0] == 40]
    new = [o for o in order if o[0] == 41]
    assert order[: len(old)] == old, f"frames of the two bursts interleave: {order}"
    assert [o[2] for o in old if o[1] == KIND_DATA] == [0, 1, 2, 3]
    assert new[0][1] == KIND_CES1 and len(new) == slot["symbols"] + 2
    for m, request in enumerate(r for r in bench.requests if r.burst == 41):
        check_fields(request, 41, slot, start_new, m)
    log(f"old burst {len(old)} frames, then new burst {len(new)} frames")


@watched(20_000)
async def sched_lead_per_burst(dut):
    """A late burst admitted behind another starts within two divisions of its admission."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    slot = slots[1]
    bench.chest(0, 70)
    bench.chest(1, 71)

    # Admit a burst due later, then a late one while its lead is divided
    await bench.admit(70, 1, clocked.cycle // 4 + 5000)
    start_late = clocked.cycle // 4 - 3000
    await bench.admit(71, 1, start_late)
    admitted = clocked.cycle
    await ClockCycles(dut.clk_i, 30)
    assert not bench.requests, "the early burst raised a request before it was due"

    # Remove the early burst so that the late one is the oldest
    await bench.cut(70, none_valid=1)
    await bench.wait_requests(1, 400)
    request = bench.requests[0]
    check_fields(request, 71, slot, start_late, 0)

    # The divider serves one burst at a time, about 25 clocks each, and the
    # conditions take up to five clocks to raise the request
    bound = 2 * 25 + 5
    delay = request.raised - admitted
    log(f"late burst raised its first request {delay} clocks after admission (bound {bound})")
    assert delay <= bound, f"first request {delay} clocks after admission, bound {bound}"


@watched(60_000)
async def sched_geometry_wait(dut):
    """A request of another geometry waits until the transform is empty."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    bench.chest(0, 50)
    bench.chest(1, 51)
    start = clocked.cycle // 4 - 20000
    await bench.admit(50, 0, start)
    await bench.admit(51, 1, start + 100)
    total = slots[0]["symbols"] + 2 + slots[1]["symbols"] + 2
    await bench.wait_requests(total, 300000)
    switch = next(i for i, r in enumerate(bench.requests) if r.burst == 51)
    old_frames = switch
    last_old_done = bench.frames_done[old_frames - 1]
    raised = bench.requests[switch].raised
    assert raised > last_old_done, (
        f"new geometry raised at {raised}, old frame left at {last_old_done}"
    )
    log(f"new geometry raised {raised - last_old_done} clocks after the old frame left")
    same = [b.raised - a.taken for a, b in zip(bench.requests[:switch], bench.requests[1:switch])]
    log(f"same-geometry request gaps: {same}")


@watched(30_000)
async def sched_reset_mid_burst(dut):
    """Reset in mid burst clears bursts and credits; a burst right after works."""
    clocked, bench, slots = await sched_start(dut, period=4, time_base=0)
    bench.chest(0, 60)
    bench.chest(1, 61)
    start = clocked.cycle // 4 - 3000
    await bench.admit(60, 1, start)
    await bench.wait_requests(2, 20000)
    await ClockCycles(dut.clk_i, 100)
    log("reset with a burst in flight, then a burst in the first clock after it")
    bench.flush = True
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.req_valid_o.value) == 0, "request raised in reset"
    bench.requests.clear()
    bench.frames_done.clear()
    bench.raised_at = None
    dut.rst_ni.value = 1
    dut.burst_valid_i.value = 1
    dut.burst_id_i.value = 61
    dut.burst_slot_i.value = 1
    dut.burst_start_i.value = (clocked.cycle // 4 - 3000) & TIME_MASK
    await FallingEdge(dut.clk_i)
    dut.burst_valid_i.value = 0
    await bench.wait_requests(slots[1]["symbols"] + 2, 100000)
    await ClockCycles(dut.clk_i, 3000)
    bursts = {r.burst for r in bench.requests}
    assert bursts == {61}, f"requests of bursts {bursts} after the reset"
    assert len(bench.requests) == slots[1]["symbols"] + 2, "frame lost or repeated after reset"
    kinds = [r.kind for r in bench.requests[:3]]
    assert kinds == [KIND_CES1, KIND_CES2, KIND_DATA], kinds
    log("burst after the reset issued every frame")
