"""Control unit tests on the hm_ctrl harness."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.apb import Apb4Bus, ApbMaster

import ctrl_model as model

CLOCK_NS = 10
TIME_MASK = (1 << 24) - 1

# Register offsets
ID = 0x000
BUILD = 0x004
CTRL = 0x008
STATUS = 0x00C
IRQ_STATUS = 0x010
IRQ_ENABLE = 0x014
REPLAY_STATUS = 0x018
AGC = 0x020
DROP = 0x024
BURST_TIMEOUT = 0x028
REPLAY_TIMEOUT = 0x02C
ACQ_LOCK = 0x030
CNT = 0x100
LB = 0x140
POWER = 0x160

# Counter indices
CNT_BURSTS = 0
CNT_FALSE_ALARMS = 1
CNT_MISSING_LOCKS = 2
CNT_ABORTS = 3
CNT_DROPPED = 4
CNT_ANT_DROPS = 5
CNT_OVERFLOWS = 6
CNT_REJECTS = 7
CNT_CLIPS = 8
CNT_REPLAY_TIMEOUTS = 12
CNT_ROTATION_FAILS = 13
CNT_CHEST_ERRORS = 14
NUM_COUNTERS = 15
OPEN_LIMIT = 8

# Interrupt bits
IRQ_APPLIED = 1 << 0
IRQ_REJECTED = 1 << 1
IRQ_ADMITTED = 1 << 2
IRQ_MISSING = 1 << 3
IRQ_FALSE = 1 << 4
IRQ_ABORT = 1 << 5
IRQ_ANT_DROP = 1 << 6
IRQ_OVERFLOW = 1 << 7
IRQ_FALLBACK = 1 << 8
IRQ_DONE = 1 << 9

INPUTS = (
    "psel penable pwrite paddr pwdata pstrb pprot sample_valid sample_last sample_time "
    "cand_valid cand_start cand_metric false_alarm armed acq_valid acq_locked acq_start acq_coarse acq_metric "
    "fine_valid fine_in_range fine_freq burst_done done_id done_slot done_snr overflow "
    "overflow_id overflow_kind overflow_symbol ant_dropped ant_late ant_stalled clip_event ant_power replay_pending "
    "store_free replay_abort_valid replay_abort_burst replay_abort_last replay_abort_none replay_abort_dropped "
    "frame_req_valid frame_req_ready frame_req_replay frame_req_id frame_req_kind frame_req_prefix "
    "replay_abort_slot "
    "rotation_fail_valid rotation_fail_burst chest_error cut_ignored"
).split()

# Clocks added to (n_act + 2) N for the shortest replay timeout, from the register header
REPLAY_LIMIT_MARGIN = model.header_defines()["HM_REPLAY_TIMEOUT_MARGIN"]


def replay_limit(fft_log2, ant_mask):
    """Shortest nonzero replay timeout that hm_ctrl passes on for this geometry."""
    return (bin(ant_mask).count("1") + 2 << fft_log2) + REPLAY_LIMIT_MARGIN


def effective_timeout(value, limit):
    """REPLAY_TIMEOUT as hm_replay gets it: 0 stays off, short values rise to the limit."""
    return value if value == 0 or value >= limit else limit


def current_build():
    return model.SMALL if os.environ.get("HM_CTRL_SMALL") == "1" else model.LARGE


class Env:
    """Harness driver: clock, resets, APB master, sample clock and monitors."""

    def __init__(self, dut):
        self.dut = dut
        self.build = current_build()
        self.apb = None
        self.now = 100000
        self.samples_on = False
        self.bursts = []
        self.cuts = []
        self.cut_log = []
        self.restarts = 0
        self.cycle = 0
        self.cand_tag = None
        self.live = {}
        self.slot_faults = []
        # Frame requests of admitted bursts, taken at once unless a test takes them by hand
        self.auto_frames = True
        self.frame_queue = []
        # Bursts whose cuts the equalizer reports as ignored
        self.ignored_ids = set()

    async def start(self):
        dut = self.dut
        for name in INPUTS:
            getattr(dut, name).value = 0
        dut.rst_n.value = 0
        dut.presetn.value = 0
        # Leave the previous test's last time step before the clock restarts
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        self.apb = ApbMaster(Apb4Bus.from_entity(dut), dut.clk)
        self.apb.log.setLevel("WARNING")
        self.apb.return_int = True
        cocotb.start_soon(self._samples())
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._scheduler())
        cocotb.start_soon(self._eq_reports())
        for _ in range(4):
            await FallingEdge(dut.clk)

    async def _samples(self):
        """Deliver one complete sample vector per clock while enabled."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.samples_on:
                self.now += 1
                dut.sample_valid.value = 1
                dut.sample_last.value = 1
                dut.sample_time.value = self.now & TIME_MASK
            else:
                dut.sample_valid.value = 0

    async def _monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if not dut.rst_n.value:
                self.frame_queue = []
                continue
            if dut.burst_valid.value:
                self.bursts.append(
                    dict(
                        id=int(dut.burst_id.value),
                        slot=int(dut.burst_slot.value),
                        start=int(dut.burst_start.value),
                        freq=int(dut.burst_freq.value),
                        emit=int(dut.burst_emit.value),
                        fallback=int(dut.burst_fallback.value),
                        tag=self.slot_tag(int(dut.burst_slot.value)),
                        cand_tag=self.cand_tag,
                    )
                )
                self.live[self.bursts[-1]["id"]] = (self.bursts[-1]["slot"], self.bursts[-1]["tag"])
                self.frame_queue.append(
                    dict(id=self.bursts[-1]["id"], frames=int(dut.burst_symbols.value) + 2, taken=0, cycle=self.cycle)
                )
            # Record the set that a candidate latches and check that held slots never change
            if dut.cand_valid.value:
                self.cand_tag = self.active_tag()
            for burst_id, (slot, tag) in self.live.items():
                if self.slot_tag(slot) != tag:
                    self.slot_faults.append((burst_id, slot, tag, self.slot_tag(slot)))
            if dut.cut_valid.value:
                cut = dict(
                    id=int(dut.cut_id.value),
                    last_valid=int(dut.cut_last_valid.value),
                    none_valid=int(dut.cut_none_valid.value),
                )
                self.cut_log.append(
                    dict(cut, replay=int(dut.cut_replay.value), slot=int(dut.cut_slot.value), cycle=self.cycle)
                )
                if not dut.cut_replay.value:
                    self.cuts.append(cut)
            if dut.det_restart.value:
                self.restarts += 1

    async def _eq_reports(self):
        """Report a cut of a burst in ignored_ids as ignored, in the clock after it, as hm_eq does."""
        dut = self.dut
        pending = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            seen = int(bool(dut.cut_valid.value) and int(dut.cut_id.value) in self.ignored_ids)
            await FallingEdge(dut.clk)
            dut.cut_ignored.value = pending
            pending = seen

    async def _scheduler(self):
        """Take the frames of every admitted burst in admission order, as the frame scheduler does."""
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            if not self.auto_frames:
                continue
            dut.frame_req_valid.value = 0
            dut.frame_req_ready.value = 0
            while self.frame_queue and self.frame_queue[0]["taken"] >= self.frame_limit(self.frame_queue[0]):
                self.frame_queue.pop(0)
            # The scheduler loads a burst in the clock after its admission at the earliest
            if self.frame_queue and self.frame_queue[0]["cycle"] + 1 < self.cycle:
                head = self.frame_queue[0]
                head["taken"] += 1
                dut.frame_req_valid.value = 1
                dut.frame_req_ready.value = 1
                dut.frame_req_id.value = head["id"]

    def frame_limit(self, entry):
        """Frames the scheduler requests for a burst, shortened by its live cuts."""
        limit = entry["frames"]
        for cut in self.cut_log:
            if not cut["replay"] and cut["id"] == entry["id"] and cut["cycle"] >= entry["cycle"]:
                limit = 0 if cut["none_valid"] else min(limit, cut["last_valid"] + 3)
        return limit

    async def take_frame(self, burst_id, kind=0, prefix=0):
        """Take one live frame request of a burst by hand."""
        await self.pulse(frame_req_valid=1, frame_req_ready=1, frame_req_id=burst_id, frame_req_kind=kind,
                         frame_req_prefix=prefix)

    def slot_tag(self, slot):
        return (int(self.dut.slot_tag.value) >> (8 * slot)) & 0xFF

    def active_tag(self):
        return self.slot_tag(int(self.dut.active_slot.value))

    async def clocks(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def rd(self, addr, error=False):
        value = await self.apb.read(addr, error_expected=error)
        await FallingEdge(self.dut.clk)
        return value

    async def wr(self, addr, data, strb=-1, error=False):
        await self.apb.write(addr, data, strb=strb, error_expected=error)
        await FallingEdge(self.dut.clk)

    async def counter(self, index):
        return await self.rd(CNT + 4 * index)

    async def program(self, cfg):
        for addr, value in model.register_words(cfg):
            await self.wr(addr, value)

    async def commit(self, enable=1):
        await self.wr(CTRL, 0x2 | enable)

    async def wait_commit(self, limit=40):
        """Poll STATUS until the commit is no longer being validated."""
        for _ in range(limit):
            status = await self.rd(STATUS)
            if not status & 1 or status & 2:
                return status
        raise AssertionError("commit still validating")

    async def pulse(self, **values):
        """Drive the named inputs for exactly one clock."""
        for name, value in values.items():
            getattr(self.dut, name).value = value
        await FallingEdge(self.dut.clk)
        for name in values:
            getattr(self.dut, name).value = 0

    async def candidate(self, start, metric=0):
        await self.pulse(cand_valid=1, cand_start=start & TIME_MASK, cand_metric=metric)

    async def acq(self, start, locked=1, coarse=0, metric=0):
        await self.pulse(acq_valid=1, acq_locked=locked, acq_start=start & TIME_MASK, acq_coarse=coarse & 0xFFF,
                         acq_metric=metric)

    async def fine(self, freq=0, in_range=1):
        await self.pulse(fine_valid=1, fine_in_range=in_range, fine_freq=freq & 0xFFFFFFFF)

    async def lock_burst(self, start, freq=0x1234, coarse=3, gap=20, metric=0, det_metric=0):
        """Run one candidate through acquisition and fine to admission."""
        count = len(self.bursts)
        await self.candidate(start, det_metric)
        await self.clocks(gap)
        await self.acq(start, coarse=coarse, metric=metric)
        await self.clocks(gap)
        await self.fine(freq)
        await self.clocks(4)
        assert len(self.bursts) == count + 1, "burst not admitted"
        burst = self.bursts[-1]
        assert burst["start"] == start & TIME_MASK
        # Keep the unwrapped start for the test's own arithmetic
        burst["time"] = start
        return burst

    async def done(self, burst, snr=0):
        self.live.pop(burst["id"], None)
        # A closed burst has had all its frames requested
        self.frame_queue = [entry for entry in self.frame_queue if entry["id"] != burst["id"]]
        await self.pulse(burst_done=1, done_id=burst["id"], done_slot=burst["slot"], done_snr=snr)

    async def apb_raw(self, addr, data=0, write=False, strb=0xF, during=None):
        """One APB access driven by hand. `during` inputs are held in the access cycle.

        Returns (prdata, pslverr, pready) sampled in the access phase.
        """
        dut = self.dut
        dut.psel.value = 1
        dut.penable.value = 0
        dut.pwrite.value = int(write)
        dut.paddr.value = addr
        dut.pwdata.value = data
        dut.pstrb.value = strb if write else 0
        await FallingEdge(dut.clk)
        dut.penable.value = 1
        for name, value in (during or {}).items():
            getattr(dut, name).value = value
        await ReadOnly()
        result = (int(dut.prdata.value), int(dut.pslverr.value), int(dut.pready.value))
        await FallingEdge(dut.clk)
        for name in during or {}:
            getattr(dut, name).value = 0
        dut.psel.value = 0
        dut.penable.value = 0
        dut.pwrite.value = 0
        return result


def log(dut, text):
    dut._log.info(text)


def watched(cycles):
    """Register a test that fails once it has run for `cycles` clocks.

    A fault that leaves a polling loop waiting forever then fails its own
    test instead of stalling the whole run.
    """
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


async def setup(dut, enable=False, samples=False):
    """Start a test from reset, optionally with ENABLE set and samples flowing."""
    env = Env(dut)
    await env.start()
    if enable:
        await env.wr(CTRL, 1)
    env.samples_on = samples
    return env


def reset_table(build):
    """Reset value of every readable register, from the register header."""
    h = model.header_defines()
    large = build.num_antennas == 4
    table = {
        ID: h["HM_ID_RESET"],
        BUILD: h["HM_BUILD_LARGE"] if large else h["HM_BUILD_SMALL"],
        CTRL: h["HM_CTRL_RESET"],
        STATUS: h["HM_STATUS_RESET"],
        # The harness drives no free store space and no pending replay
        REPLAY_STATUS: 0,
        IRQ_STATUS: 0,
        IRQ_ENABLE: 0,
        AGC: h["HM_AGC_RESET"],
        DROP: h["HM_DROP_RESET"],
        BURST_TIMEOUT: h["HM_BURST_TIMEOUT_RESET"],
        REPLAY_TIMEOUT: h["HM_REPLAY_TIMEOUT_RESET"],
        ACQ_LOCK: h["HM_ACQ_LOCK_RESET"],
        0x040: h["HM_CFG_TAG_RESET"],
        0x044: h["HM_CFG_FFT_RESET"],
        0x048: h["HM_CFG_ANT_RESET_LARGE"] if large else h["HM_CFG_ANT_RESET_SMALL"],
        0x04C: h["HM_CFG_BAND_RESET"],
        0x050: h["HM_CFG_MOD_RESET"],
        0x054: h["HM_CFG_SYMBOLS_RESET"],
        0x058: h["HM_CFG_ACQ_RESET"],
        0x05C: h["HM_CFG_DET_RESET"],
    }
    for i in range(16):
        table[0x080 + 4 * i] = h.get(f"HM_CFG_PILOT{i}_RESET", 0)
    for i in range(NUM_COUNTERS):
        table[CNT + 4 * i] = 0
    for i in range(5):
        table[LB + 4 * i] = 0
    for i in range(4):
        table[POWER + 4 * i] = 0
    # The header and the documented default configuration must agree
    defaults = dict(model.register_words(model.default_config(build)))
    for addr, value in defaults.items():
        assert table[addr] == value, f"header reset of 0x{addr:03x} differs from the default set"
    return table


# Writable bits of each RW register
RW_MASKS = {
    AGC: 0x800FFFFF,
    DROP: 0x00FFFFFF,
    BURST_TIMEOUT: 0x00FFFFFF,
    REPLAY_TIMEOUT: 0x00FFFFFF,
    ACQ_LOCK: 0x0000FFFF,
    IRQ_ENABLE: 0x3FF,
    0x040: 0xFF,
    0x044: 0x03FF000F,
    0x048: 0x00000F7F,
    0x04C: 0x001F03FF,
    0x050: 0x0F070107,
    0x054: 0x3FF,
    0x058: 0xFF1F,
    0x05C: 0xFFFF,
}
for _i in range(16):
    RW_MASKS[0x080 + 4 * _i] = 0x7FF
READ_ONLY = [ID, BUILD, STATUS, REPLAY_STATUS] + [CNT + 4 * i for i in range(NUM_COUNTERS)] + [LB + 4 * i for i in range(5)]
READ_ONLY += [POWER + 4 * i for i in range(4)]


@watched(20_000)
async def test_reset_values(dut):
    """Every register reads its reset value and the settings ports follow."""
    env = await setup(dut)
    table = reset_table(env.build)
    for addr, value in sorted(table.items()):
        got = await env.rd(addr)
        assert got == value, f"0x{addr:03x}: read 0x{got:08x}, reset 0x{value:08x}"
    log(dut, f"{len(table)} registers hold their reset values")
    assert int(dut.agc_target.value) == 0x1000 and int(dut.agc_enable.value) == 1
    assert int(dut.agc_step.value) == 1 and int(dut.stall_timeout.value) == 256
    assert int(dut.clip_limit.value) == 8 and int(dut.acq_lock_threshold.value) == 0x4000
    assert int(dut.replay_timeout.value) == 65536
    assert int(dut.active_slot.value) == 0 and int(dut.irq.value) == 0
    for slot in range(4):
        assert env.slot_tag(slot) == 0


@watched(20_000)
async def test_access_types(dut):
    """RW fields, byte strobes, read-only and unmapped addresses."""
    env = await setup(dut)
    rng = random.Random(11)
    table = reset_table(env.build)
    mirror = dict(table)

    # Write random values to every RW register
    for addr, mask in RW_MASKS.items():
        value = rng.getrandbits(32)
        await env.wr(addr, value)
        mirror[addr] = value & mask
    for addr, mask in RW_MASKS.items():
        got = await env.rd(addr)
        assert got == mirror[addr], f"0x{addr:03x}: 0x{got:08x} != 0x{mirror[addr]:08x}"
    log(dut, "RW registers keep exactly their field bits")

    # Write single bytes
    for addr, mask in RW_MASKS.items():
        strb = rng.randint(0, 15)
        value = rng.getrandbits(32)
        await env.wr(addr, value, strb=strb)
        lanes = sum(0xFF << (8 * b) for b in range(4) if strb >> b & 1)
        mirror[addr] = (mirror[addr] & ~lanes | value & lanes) & mask
        got = await env.rd(addr)
        assert got == mirror[addr], f"0x{addr:03x} strobe {strb:x}: 0x{got:08x}"
    log(dut, "byte strobes select the bytes written")

    # Check the settings ports against the registers
    assert int(dut.agc_target.value) == mirror[AGC] & 0xFFFF
    assert int(dut.agc_step.value) == mirror[AGC] >> 16 & 0xF
    assert int(dut.agc_enable.value) == mirror[AGC] >> 31
    assert int(dut.stall_timeout.value) == mirror[DROP] & 0xFFFF
    assert int(dut.clip_limit.value) == mirror[DROP] >> 16 & 0xFF
    assert int(dut.acq_lock_threshold.value) == mirror[ACQ_LOCK]
    limit = replay_limit(7, (1 << env.build.num_antennas) - 1)
    assert int(dut.replay_timeout.value) == effective_timeout(mirror[REPLAY_TIMEOUT], limit)

    # Write read-only registers
    for addr in READ_ONLY:
        before = await env.rd(addr)
        await env.wr(addr, rng.getrandbits(32), error=True)
        assert await env.rd(addr) == before
    log(dut, "writes to read-only registers raise PSLVERR and change nothing")

    # Access unmapped and misaligned addresses
    mapped = set(table)
    holes = [a for a in range(0, 0x1000, 4) if a not in mapped]
    for addr in rng.sample(holes, 40) + [0x001, 0x046, 0x103, 0x152, 0xFFC]:
        await env.rd(addr, error=True)
        await env.wr(addr, rng.getrandbits(32), error=True)
    for addr, value in mirror.items():
        if addr not in (STATUS,):
            assert await env.rd(addr) == value, f"0x{addr:03x} changed by an erroneous write"
    log(dut, "unmapped and misaligned addresses raise PSLVERR")

    # Write only commit and clear bits of CTRL, which read back as zero
    await env.wr(CTRL, 0x1)
    assert await env.rd(CTRL) == 1
    await env.wr(CTRL, 0x4)
    assert await env.rd(CTRL) == 0
    await env.wr(CTRL, 0x2, strb=0x2)
    await env.clocks(10)
    assert (await env.rd(STATUS)) >> 2 & 3 == 0, "commit without its byte strobe took effect"


def rule_cases(build):
    """One legal and one illegal set per validator rule."""
    base = model.default_config(build)
    cases = []

    def case(reason, **fields):
        cfg = base.copy()
        for name, value in fields.items():
            setattr(cfg, name, value)
        cases.append((reason, cfg))

    top = build.fft_max_log2
    case(model.FFT_SIZE, fft_log2=6)
    case(model.FFT_SIZE, fft_log2=top + 1, cp_len=(1 << (top + 1)) // 8)
    widest = (7 << top) // 16 - 1
    case(0, fft_log2=top, cp_len=(1 << top) // 16, occ_half=widest, pilot_bin=[-widest, -15, 14, widest - 1] + [0] * 12)
    case(model.PREFIX, cp_len=7)
    case(model.PREFIX, cp_len=33)
    case(0, cp_len=8)
    case(0, cp_len=32)
    case(model.PERIOD, sample_period=3, ant_mask=1)
    case(0, sample_period=4)
    case(model.ANT_MASK, ant_mask=0)
    if build.num_antennas < 4:
        case(model.ANT_MASK, ant_mask=1 << build.num_antennas)
    case(0, ant_mask=1 << (build.num_antennas - 1))
    case(model.OCC_HALF, occ_half=56)
    case(model.OCC_HALF, pilot_pairs=2, pilot_bin=[-3, 2] + [0] * 14, occ_half=3)
    case(0, occ_half=55, pilot_bin=[-55, -15, 14, 54] + [0] * 12)
    # Narrow bands whose data symbols lock, and the narrowest legal band
    case(model.NARROW_BAND, pilot_pairs=2, pilot_bin=[3, -4] + [0] * 14, occ_half=4)
    case(model.NARROW_BAND, pilot_pairs=2, pilot_bin=[6, -8] + [0] * 14, occ_half=8)
    case(model.NARROW_BAND, pilot_pairs=2, pilot_bin=[-31, 30] + [0] * 14, occ_half=31)
    case(0, pilot_pairs=2, pilot_bin=[-32, 31] + [0] * 14, occ_half=32)
    case(0, pilot_pairs=16, pilot_bin=[-32 + 4 * i for i in range(8)] + [3 + 4 * i for i in range(8)], occ_half=32)
    case(model.OCC_HALF, pilot_pairs=16, pilot_bin=[-31 + 4 * i for i in range(8)] + [2 + 4 * i for i in range(8)],
         occ_half=31)
    case(model.PILOT_COUNT, pilot_pairs=0)
    case(model.PILOT_COUNT, pilot_pairs=17, occ_half=55)
    case(0, pilot_pairs=16, pilot_bin=[-52 + 4 * i for i in range(8)] + [3 + 4 * i for i in range(8)])
    case(model.PILOT_RANGE, pilot_bin=[-53, -15, 14, 42] + [0] * 12)
    case(model.PILOT_RANGE, pilot_bin=[-43, -15, 14, 52] + [0] * 12)
    case(model.PILOT_RANGE, pilot_bin=[-43, -1, 14, 42] + [0] * 12)
    case(model.PILOT_RANGE, pilot_bin=[-43, 0, 14, 42] + [0] * 12)
    case(0, pilot_bin=[-52, -2, 1, 51] + [0] * 12)
    case(model.PILOT_OVERLAP, pilot_bin=[-43, -15, -14, 42] + [0] * 12)
    case(model.PILOT_OVERLAP, pilot_bin=[42, -15, 14, 42] + [0] * 12)
    case(0, pilot_bin=[-43, -15, -13, 42] + [0] * 12)
    case(model.PILOT_SPAN, pilot_bin=[-20, -15, 14, 30] + [0] * 12)
    case(0, pilot_bin=[-20, -15, 14, 31] + [0] * 12)
    case(model.MODULATION, modulation=5)
    case(0, modulation=4)
    case(model.SYMBOLS, num_symbols=0)
    case(0, num_symbols=1023)
    case(model.TRACK_PERIOD, track_period=1)
    case(model.TRACK_PERIOD, track_period=9)
    case(0, track_period=2)
    case(0, track_period=8)
    case(model.SMOOTH_SPAN, smooth_span=4)
    case(0, smooth_span=7)
    case(model.ACQ_WINDOW, acq_window=4)
    case(model.ACQ_WINDOW, acq_window=20)
    case(model.ACQ_WINDOW, acq_window=10)
    case(0, acq_window=8)
    # Plateau at the acquisition budget and one past it, across thresholds and sizes
    case(0, det_plateau=21)
    case(model.PLATEAU, det_plateau=22)
    case(model.ACQ_WINDOW, det_plateau=22, acq_window=4)
    for threshold in (0x0000, 0x4FFF, 0x5000, 0x8000, 0xCFFF):
        for log2 in sorted({7, 9, top}):
            limit = model.plateau_limit(1 << log2, threshold)
            shape = dict(fft_log2=log2, cp_len=(1 << log2) // 16, det_threshold=threshold)
            case(0, det_plateau=min(limit, 255), **shape)
            if limit < 255:
                case(model.PLATEAU, det_plateau=limit + 1, **shape)

    # Every other entry of the plateau table at its limit and one past it, at N = 128
    for threshold in (0x1800, 0x2800, 0x3800, 0x6800, 0x7800, 0x9800, 0xA800, 0xB800, 0xE800):
        limit = model.plateau_limit(128, threshold)
        shape = dict(fft_log2=7, cp_len=8, det_threshold=threshold)
        if limit >= 0:
            case(0, det_plateau=limit, **shape)
        case(model.PLATEAU, det_plateau=limit + 1, **shape)

    # Thresholds that a 10 dB burst never reaches leave no legal plateau
    case(model.PLATEAU, det_threshold=0xD000, det_plateau=0)
    case(model.PLATEAU, det_threshold=0xFFFF, fft_log2=top, cp_len=(1 << top) // 16, det_plateau=1)
    # Block mode fits, exactly full and one vector over
    active = build.num_antennas
    full = build.replay_depth // (128 * active) - 2
    case(0, block_mode=1, num_symbols=full, sample_period=8)
    case(model.REPLAY_FIT, block_mode=1, num_symbols=full + 1, sample_period=8)
    if active == 4:
        case(model.REPLAY_SLOT, block_mode=1, sample_period=4)
    case(0, block_mode=1, ant_mask=1, sample_period=4, num_symbols=20)
    return [(reason, cfg) for reason, cfg in cases]


@watched(60_000)
async def test_validator_rules(dut):
    """Each rule with a legal and an illegal set, then random sets against the model."""
    env = await setup(dut)
    await env.wr(IRQ_ENABLE, 0x3FF)
    rng = random.Random(5)
    rejects = 0
    cases = rule_cases(env.build)
    for number in range(120):
        cases.append((None, model.mutate(rng, model.legal_config(rng, env.build))))
    tag = 1
    for index, (reason, cfg) in enumerate(cases):
        cfg.tag = tag
        expected = model.validate(cfg, env.build)
        if reason is not None:
            assert expected == reason, f"case {index}: model gives {expected}, case says {reason}"
        active_before = env.active_tag()
        await env.program(cfg)
        await env.commit(enable=0)
        status = await env.wait_commit()
        for _ in range(10):
            if not status & 1:
                break
            status = await env.rd(STATUS)
        result, code = status >> 2 & 3, status >> 4 & 0x1F
        irq_status = await env.rd(IRQ_STATUS)
        if expected:
            rejects += 1
            assert (result, code) == (2, expected), f"case {index}: result {result} code {code}, model {expected}"
            assert env.active_tag() == active_before
            assert irq_status & IRQ_REJECTED and dut.irq.value == 1
        else:
            assert (result, code) == (1, 0), f"case {index}: legal set gave result {result} code {code}"
            assert env.active_tag() == tag
            assert irq_status & IRQ_APPLIED
        await env.wr(IRQ_STATUS, irq_status)
        tag = tag % 255 + 1
        if index % 20 == 0:
            log(dut, f"validator case {index} of {len(cases)}: code {expected}")
    assert await env.counter(CNT_REJECTS) == rejects
    log(dut, f"{len(cases)} sets checked, {rejects} rejected as the model predicts")


@watched(20_000)
async def test_commit_snapshot_and_busy(dut):
    """A shadow write and a second commit while a commit waits."""
    env = await setup(dut)
    cfg = model.default_config(env.build)
    cfg.tag = 0x21
    await env.program(cfg)
    dut.armed.value = 1
    await env.commit()
    status = await env.wait_commit()
    assert status & 2, "legal set should wait while the detector is armed"

    # Change the shadow and commit again while the first one waits
    await env.wr(0x040, 0x22)
    await env.commit()
    status = await env.rd(STATUS)
    assert status >> 2 & 3 == 2 and status >> 4 & 0x1F == model.BUSY
    assert status & 2, "the waiting commit must survive a busy rejection"
    assert await env.counter(CNT_REJECTS) == 1
    await env.clocks(20)
    assert env.active_tag() == 0

    # Release the detector, the snapshot applies
    dut.armed.value = 0
    await env.clocks(3)
    assert env.active_tag() == 0x21, "the pending set is the snapshot at commit"
    assert await env.rd(0x040) == 0x22
    status = await env.rd(STATUS)
    assert status & 3 == 0 and status >> 2 & 3 == 1
    log(dut, "snapshot applied, shadow write and busy commit left it alone")


@watched(30_000)
async def test_activation_rules(dut):
    """Activation blocked by armed, a candidate, a streaming burst and a replay."""
    env = await setup(dut)
    base = model.default_config(env.build)
    await env.wr(CTRL, 1)

    # Candidate in progress blocks
    cfg = base.copy()
    cfg.tag = 1
    await env.program(cfg)
    await env.candidate(1000)
    await env.commit()
    await env.clocks(30)
    assert env.active_tag() == 0
    await env.pulse(false_alarm=1)
    await env.clocks(2)
    assert env.active_tag() == 1
    log(dut, "a candidate in acquisition held the commit back")

    # Commit and candidate in the same cycle, the burst keeps the old set
    cfg.tag = 2
    cfg.modulation = 3
    await env.program(cfg)
    restarts = env.restarts
    dut.armed.value = 1
    await env.commit()
    assert (await env.wait_commit()) & 2, "set should wait while armed"
    env.samples_on = True
    dut.armed.value = 0
    await env.pulse(cand_valid=1, cand_start=env.now)
    assert env.active_tag() == 1
    burst = await env.lock_burst(env.now - 60)
    assert burst["tag"] == 1, "the burst must keep the set active at its candidate"
    assert env.active_tag() == 1, "a streaming burst blocks activation"
    log(dut, "candidate won over a commit in the same cycle")

    # Streaming ends when the last symbol's last sample arrives
    end = model.symbol_end(burst["time"], 128, 16, 15)
    log(dut, f"waiting for the burst's last sample at {end}, now {env.now}")
    while env.now < end - 2:
        await env.clocks(1)
    assert env.active_tag() == 1
    await env.clocks(8)
    assert env.active_tag() == 2
    assert env.restarts == restarts, "a modulation change must not restart the detector"
    log(dut, "applied once the last sample of the burst arrived")

    # Replay pending blocks a geometry change but not a tag change
    dut.replay_pending.value = 1
    cfg.tag = 3
    await env.program(cfg)
    await env.commit()
    await env.wait_commit()
    await env.clocks(3)
    assert env.active_tag() == 3
    cfg.tag = 4
    cfg.cp_len = 20
    await env.program(cfg)
    await env.commit()
    await env.clocks(40)
    assert env.active_tag() == 3
    dut.replay_pending.value = 0
    await env.clocks(3)
    assert env.active_tag() == 4
    assert env.restarts == restarts
    log(dut, "a pending replay held back only the geometry change")

    # Commit one cycle before a candidate, the burst gets the new set
    cfg.tag = 6
    await env.program(cfg)
    dut.armed.value = 1
    await env.commit()
    await env.wait_commit()
    dut.armed.value = 0
    await env.clocks(1)
    await env.pulse(cand_valid=1, cand_start=env.now)
    assert env.active_tag() == 6
    early = await env.lock_burst(env.now - 60)
    assert early["tag"] == 6
    await env.done(early)
    while env.now < model.symbol_end(early["time"], 128, 20, 15) + 4:
        await env.clocks(16)
    log(dut, "a commit one cycle before the candidate reached the burst")

    # A detection change restarts the detector
    cfg.tag = 5
    cfg.det_plateau = 20
    await env.program(cfg)
    await env.commit()
    await env.wait_commit()
    await env.clocks(3)
    assert env.active_tag() == 5 and env.restarts == restarts + 1
    env.samples_on = False
    assert await env.counter(CNT_BURSTS) == 2


@watched(30_000)
async def test_four_slots(dut):
    """Four bursts hold four slots and a fifth set waits for a free one."""
    env = await setup(dut, enable=True, samples=True)
    base = model.default_config(env.build)
    base.num_symbols = 1
    held = []
    for tag in range(1, 5):
        burst = await env.lock_burst(env.now)
        held.append(burst)
        assert burst["tag"] == tag - 1
        cfg = base.copy()
        cfg.tag = tag
        await env.program(cfg)
        await env.commit()
        for _ in range(2000):
            await env.clocks(16)
            if env.active_tag() == tag or tag == 4:
                break
    slots = sorted(b["slot"] for b in held)
    assert slots == [0, 1, 2, 3], f"bursts hold slots {slots}"
    while env.now < model.symbol_end(held[-1]["time"], 128, 16, 0) + 4:
        await env.clocks(16)
    await env.clocks(20)
    status = await env.rd(STATUS)
    assert status >> 28 == 0xF and status & 2, "fifth set must wait with every slot held"
    assert env.active_tag() == 3
    log(dut, "fifth set waits while four bursts hold four slots")

    # Free the oldest burst's slot
    await env.done(held[0])
    await env.clocks(3)
    assert env.active_tag() == 4
    assert int(dut.active_slot.value) == held[0]["slot"]
    for burst in held[1:]:
        await env.done(burst)
    await env.clocks(2)
    assert (await env.rd(STATUS)) >> 28 == 0
    env.samples_on = False


@watched(20_000)
async def test_sequencer_paths(dut):
    """Lock, missing lock in acquisition and in fine, false alarm and a newer candidate."""
    env = await setup(dut)
    await env.wr(IRQ_ENABLE, 0x3FF)
    env.samples_on = True

    # Disabled control ignores candidates
    await env.candidate(100)
    await env.clocks(2)
    assert (await env.rd(STATUS)) >> 16 & 7 == 0
    await env.wr(CTRL, 1)

    # Missing lock from the acquisition metric
    await env.candidate(200)
    await env.clocks(2)
    assert (await env.rd(STATUS)) >> 16 & 7 == 1 and dut.burst_active.value == 1
    await env.acq(200, locked=0)
    await env.clocks(2)
    assert (await env.rd(STATUS)) >> 16 & 7 == 0 and dut.burst_active.value == 0

    # Missing lock from the fine estimate
    await env.candidate(300)
    await env.clocks(3)
    await env.acq(300)
    await env.clocks(3)
    assert (await env.rd(STATUS)) >> 16 & 7 == 2
    await env.fine(in_range=0)
    await env.clocks(2)

    # False alarm and a newer candidate
    await env.candidate(400)
    await env.pulse(false_alarm=1)
    await env.candidate(500)
    await env.candidate(600)
    await env.acq(600, locked=0)
    await env.clocks(2)
    assert not env.bursts
    assert await env.counter(CNT_MISSING_LOCKS) == 4
    assert await env.counter(CNT_FALSE_ALARMS) == 1
    assert (await env.rd(STATUS)) >> 28 == 0, "dropped candidates must release their slot"
    irq_status = await env.rd(IRQ_STATUS)
    assert irq_status == IRQ_MISSING | IRQ_FALSE, f"irq status 0x{irq_status:x}"
    log(dut, "missing locks and false alarms counted, no burst admitted")

    # Lock and admit
    start = env.now - 300
    burst = await env.lock_burst(start, freq=-12345, coarse=-7)
    assert burst == dict(id=0, slot=0, start=start, freq=(-12345) & 0xFFFFFFFF, emit=1, fallback=0, tag=0, cand_tag=0, time=start)
    assert await env.rd(LB) == 0, "LB_ID changed before the burst closed"
    await env.done(burst, snr=0x55)
    await env.clocks(2)
    assert await env.rd(LB) == 1 << 31
    assert await env.rd(LB + 4) == start
    assert await env.rd(LB + 8) == (-7) & 0xFFFFFFFF
    assert await env.rd(LB + 12) == (-12345) & 0xFFFFFFFF
    assert await env.rd(LB + 16) == 16 | 1 << 21 | 0x55 << 24
    second = await env.lock_burst(env.now - 300)
    assert second["id"] == 1
    await env.done(second)
    assert await env.counter(CNT_BURSTS) == 2
    log(dut, "locked bursts admitted with ids 0 and 1 and their statistics")

    # Block-mode set falls back to successive mode
    cfg = model.default_config(env.build)
    cfg.tag = 0x42
    cfg.block_mode = 1
    cfg.num_symbols = 4
    cfg.ant_mask = 1
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x42:
        await env.clocks(16)
    fallback = await env.lock_burst(env.now - 300)
    assert fallback["fallback"] == 1 and fallback["emit"] == 1
    assert (await env.rd(IRQ_STATUS)) & IRQ_FALLBACK
    await env.done(fallback)
    env.samples_on = False


@watched(200_000)
async def test_preemption(dut):
    """A new burst cuts the old one at the last symbol boundary before its start."""
    env = await setup(dut, enable=True, samples=True)
    # Start close to the time index wrap, so that some trials straddle it
    env.now = (1 << 24) - 25000
    rng = random.Random(3)
    size, cp, symbols = 128, 16, 16
    for trial in range(12):
        old = await env.lock_burst(env.now - 400)
        # Place the new start anywhere from the training block to past the burst
        new_start = old["time"] + rng.randint(300, model.symbol_end(0, size, cp, symbols - 1) + 200)
        if trial == 0:
            new_start = old["time"] + model.symbol_end(0, size, cp, 4)
        if trial == 1:
            new_start = old["time"] + model.symbol_end(0, size, cp, 4) + 1
        while env.now < new_start + 2 * size:
            await env.clocks(1)
        cuts = len(env.cuts)
        expected = model.symbols_before(old["time"], size, cp, symbols, new_start)
        new = await env.lock_burst(new_start)
        await env.clocks(2)
        if expected == symbols:
            assert len(env.cuts) == cuts, "a burst that ended before the new start is not cut"
        else:
            cut = env.cuts[-1]
            assert cut["id"] == old["id"]
            assert cut["none_valid"] == int(expected == 0)
            assert cut["last_valid"] == max(expected - 1, 0), f"trial {trial}: {cut} expected {expected}"
        log(dut, f"preemption {trial} at time index {new_start & TIME_MASK}: old burst keeps {expected} symbols")
        await env.done(old)
        await env.done(new)
        # Let the new burst arrive whole
        while env.now < model.symbol_end(new["time"], size, cp, symbols - 1) + 2:
            await env.clocks(16)
    aborts = await env.counter(CNT_ABORTS)
    assert aborts == len(env.cuts)
    env.samples_on = False

    # A missing lock leaves the streaming burst untouched
    env.samples_on = True
    old = await env.lock_burst(env.now - 300)
    await env.clocks(500)
    cuts = len(env.cuts)
    await env.candidate(env.now - 200)
    await env.acq(env.now - 200)
    await env.clocks(10)
    await env.fine(in_range=0)
    await env.clocks(10)
    assert len(env.cuts) == cuts
    await env.done(old)
    env.samples_on = False


@watched(20_000)
async def test_aborts(dut):
    """Overflow, loss of every antenna and the burst timeout."""
    env = await setup(dut, enable=True)
    await env.wr(IRQ_ENABLE, 0x3FF)
    size, cp, symbols = 128, 16, 16
    full_mask = (1 << env.build.num_antennas) - 1

    # Overflow on data symbol 5 keeps symbols 0 to 4
    env.samples_on = True
    burst = await env.lock_burst(env.now - 300)
    await env.pulse(overflow=1, overflow_id=burst["id"], overflow_kind=2, overflow_symbol=5)
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=burst["id"], last_valid=4, none_valid=0)
    assert await env.counter(CNT_DROPPED) == 11
    await env.pulse(overflow=1, overflow_id=burst["id"], overflow_kind=2, overflow_symbol=7)
    await env.clocks(2)
    assert len(env.cuts) == 1, "a burst is cut only once"
    await env.done(burst)
    assert (await env.rd(LB + 16)) & 0x703FF == 2 << 16 | 5
    log(dut, "overflow cut keeps the symbols before the lost frame")

    # Overflow on a channel-estimation frame keeps nothing
    burst = await env.lock_burst(env.now - 300)
    await env.pulse(overflow=1, overflow_id=burst["id"], overflow_kind=0, overflow_symbol=0)
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=burst["id"], last_valid=0, none_valid=1)
    await env.done(burst)

    # Every antenna dropped keeps the symbols that have arrived
    burst = await env.lock_burst(env.now - 300)
    await env.clocks(800)
    dut.ant_dropped.value = 1
    await env.clocks(5)
    assert len(env.cuts) == 2
    arrived_limit = env.now
    dut.ant_dropped.value = full_mask
    await env.clocks(3)
    expected = model.symbols_before(burst["time"], size, cp, symbols, arrived_limit + 1)
    assert env.cuts[-1]["id"] == burst["id"]
    assert env.cuts[-1]["last_valid"] == expected - 1, f"{env.cuts[-1]} expected {expected}"
    dut.ant_dropped.value = 0
    assert await env.counter(CNT_ANT_DROPS) == env.build.num_antennas
    await env.done(burst)
    assert (await env.rd(LB + 16)) >> 20 & 1 == 1
    log(dut, "losing every antenna cut the burst after its arrived symbols")

    # Timeout after the input stops
    await env.wr(BURST_TIMEOUT, 100)
    burst = await env.lock_burst(env.now - 300)
    await env.clocks(600)
    env.samples_on = False
    stop = env.now
    await env.clocks(95)
    assert len(env.cuts) == 3
    await env.clocks(10)
    expected = model.symbols_before(burst["time"], size, cp, symbols, stop + 1)
    assert env.cuts[-1]["last_valid"] == expected - 1 and len(env.cuts) == 4
    await env.done(burst)
    assert (await env.rd(LB + 16)) >> 16 & 7 == 4
    assert await env.counter(CNT_ABORTS) == 4
    assert await env.counter(CNT_OVERFLOWS) == 3
    log(dut, "burst timeout cut the burst after its arrived symbols")


@watched(80_000)
async def test_overflow_of_other_bursts(dut):
    """An overflow of a burst that is no longer the stream record, or was cut already, still cuts it."""
    env = await setup(dut, enable=True, samples=True)
    await env.wr(IRQ_ENABLE, 0x3FF)
    size, cp, symbols = 128, 16, 16

    async def counters():
        return dict(aborts=await env.counter(CNT_ABORTS), dropped=await env.counter(CNT_DROPPED),
                    overflows=await env.counter(CNT_OVERFLOWS))

    async def expect_cut(burst, kept, before, dropped, what):
        cut = env.cut_log[-1]
        want = dict(id=burst["id"], last_valid=max(kept - 1, 0), none_valid=int(kept == 0), replay=0, slot=burst["slot"])
        seen = {key: cut[key] for key in want}
        assert seen == want, f"{what}: cut {seen}, expected {want}"
        after = await counters()
        assert after == dict(aborts=before["aborts"] + 1, dropped=before["dropped"] + dropped,
                             overflows=before["overflows"] + 1), f"{what}: counters {after} from {before}"
        status = await env.rd(IRQ_STATUS)
        assert status & IRQ_OVERFLOW and status & IRQ_ABORT, f"{what}: IRQ_STATUS 0x{status:x}"
        await env.wr(IRQ_STATUS, 0x3FF)
        log(dut, f"{what}: burst {burst['id']} cut after {kept} symbols, {dropped} dropped")

    # An older burst that arrived whole, overflowing after a newer burst took the stream record
    older = await env.lock_burst(env.now - 300)
    while env.now < model.symbol_end(older["time"], size, cp, symbols - 1) + 400:
        await env.clocks(16)
    newer = await env.lock_burst(env.now - 300)
    assert not env.cut_log, "a burst that ended before the next start is not cut"
    before = await counters()
    await env.pulse(overflow=1, overflow_id=older["id"], overflow_kind=2, overflow_symbol=3)
    await env.clocks(3)
    await expect_cut(older, 3, before, symbols - 3, "older burst")

    # A later frame of the same burst is beyond its cut and changes nothing
    cuts = len(env.cut_log)
    await env.pulse(overflow=1, overflow_id=older["id"], overflow_kind=2, overflow_symbol=5)
    await env.clocks(3)
    assert len(env.cut_log) == cuts, "an overflow beyond the cut must not cut again"
    await env.done(older)
    assert (await env.rd(LB + 16)) & 0x703FF == 2 << 16 | 3
    log(dut, "LB_RESULT of the older burst names the overflow and 3 symbols")

    # A preempted burst whose kept frames overflow is cut a second time
    while env.now < model.symbol_end(newer["time"], size, cp, 4) + 10:
        await env.clocks(1)
    new_start = env.now
    while env.now < new_start + 2 * size:
        await env.clocks(1)
    kept = model.symbols_before(newer["time"], size, cp, symbols, new_start)
    third = await env.lock_burst(new_start)
    await env.clocks(2)
    assert env.cut_log[-1]["id"] == newer["id"] and env.cut_log[-1]["last_valid"] == kept - 1
    await env.wr(IRQ_STATUS, 0x3FF)
    before = await counters()
    await env.pulse(overflow=1, overflow_id=newer["id"], overflow_kind=2, overflow_symbol=kept)
    await env.clocks(3)
    assert (await counters())["aborts"] == before["aborts"], "an overflow past the preemption cut changes nothing"
    before = await counters()
    await env.pulse(overflow=1, overflow_id=newer["id"], overflow_kind=2, overflow_symbol=1)
    await env.clocks(3)
    await expect_cut(newer, 1, before, kept - 1, "preempted burst")
    await env.done(newer)
    assert (await env.rd(LB + 16)) & 0x703FF == 2 << 16 | 1

    # A stream burst cut by the timeout overflows on a kept frame
    await env.wr(BURST_TIMEOUT, 100)
    while env.now < model.symbol_end(third["time"], size, cp, 6) + 10:
        await env.clocks(1)
    env.samples_on = False
    await env.clocks(110)
    assert env.cut_log[-1]["id"] == third["id"] and env.cut_log[-1]["last_valid"] == 6, env.cut_log[-1]
    await env.wr(IRQ_STATUS, 0x3FF)
    before = await counters()
    await env.pulse(overflow=1, overflow_id=third["id"], overflow_kind=1, overflow_symbol=0)
    await env.clocks(3)
    await expect_cut(third, 0, before, 7, "stream burst after a timeout cut")
    await env.done(third)
    await env.wr(BURST_TIMEOUT, 0)
    env.samples_on = True

    # A preemption and an overflow of a kept frame in one clock give two cuts
    old = await env.lock_burst(env.now - 300)
    while env.now < model.symbol_end(old["time"], size, cp, 8) + 10:
        await env.clocks(1)
    new_start = env.now
    while env.now < new_start + 2 * size:
        await env.clocks(1)
    kept = model.symbols_before(old["time"], size, cp, symbols, new_start)
    count = len(env.bursts)
    await env.candidate(new_start)
    await env.clocks(20)
    await env.acq(new_start)
    await env.clocks(20)
    before = await counters()
    cuts = len(env.cut_log)
    await env.pulse(fine_valid=1, fine_in_range=1, fine_freq=0x55, overflow=1, overflow_id=old["id"],
                    overflow_kind=2, overflow_symbol=2)
    await env.clocks(4)
    assert len(env.bursts) == count + 1
    first, second = env.cut_log[cuts:cuts + 2]
    assert (first["id"], first["last_valid"]) == (old["id"], kept - 1), env.cut_log[cuts:]
    assert (second["id"], second["last_valid"], second["none_valid"]) == (old["id"], 1, 0), env.cut_log[cuts:]
    after = await counters()
    assert after == dict(aborts=before["aborts"] + 2, dropped=before["dropped"] + symbols - 2,
                         overflows=before["overflows"] + 1), f"counters {after} from {before}"
    log(dut, f"preemption kept {kept} symbols and the overflow in the same clock cut it to 2")
    await env.done(old)
    assert (await env.rd(LB + 16)) & 0x703FF == 2 << 16 | 2
    await env.done(env.bursts[-1])

    # An older burst's overflow cut takes the bus ahead of a replay abort that arrives with it
    older = await env.lock_burst(env.now - 300)
    while env.now < model.symbol_end(older["time"], size, cp, symbols - 1) + 400:
        await env.clocks(16)
    newer = await env.lock_burst(env.now - 300)
    cuts = len(env.cut_log)
    await env.pulse(overflow=1, overflow_id=older["id"], overflow_kind=2, overflow_symbol=4)
    await env.pulse(replay_abort_valid=1, replay_abort_burst=newer["id"], replay_abort_slot=newer["slot"],
                    replay_abort_last=2, replay_abort_dropped=13)
    await env.clocks(4)
    got = env.cut_log[cuts:]
    assert [(c["id"], c["replay"], c["last_valid"]) for c in got] == [(older["id"], 0, 3), (newer["id"], 1, 2)], got
    assert got[1]["cycle"] == got[0]["cycle"] + 1, got
    log(dut, "the overflow cut of the older burst went first and the replay cut one clock later")
    await env.done(older)
    await env.done(newer)
    env.samples_on = False


@watched(20_000)
async def test_collisions(dut):
    """W1C against a new event, a read against an increment, clear against an event."""
    env = await setup(dut, enable=True)
    await env.wr(IRQ_ENABLE, IRQ_FALSE)
    await env.pulse(false_alarm=1)
    await env.clocks(2)
    assert dut.irq.value == 1

    # Clear the bit in the cycle of a new false alarm
    await env.apb_raw(IRQ_STATUS, IRQ_FALSE, write=True, during=dict(false_alarm=1))
    assert await env.rd(IRQ_STATUS) == IRQ_FALSE, "the event must win over W1C"
    await env.apb_raw(IRQ_STATUS, IRQ_FALSE, write=True)
    assert await env.rd(IRQ_STATUS) == 0
    await env.clocks(2)
    assert dut.irq.value == 0
    log(dut, "W1C and a new event in one cycle leave the bit set")

    # Read the counter in the cycle it increments
    before = await env.counter(CNT_FALSE_ALARMS)
    data, error, ready = await env.apb_raw(CNT + 4 * CNT_FALSE_ALARMS, during=dict(false_alarm=1))
    assert (data, error, ready) == (before, 0, 1)
    assert await env.counter(CNT_FALSE_ALARMS) == before + 1
    log(dut, "a read in the cycle of an increment returns the old value")

    # Clear the counters in the cycle of a new false alarm
    await env.apb_raw(CTRL, 0x5, write=True, during=dict(false_alarm=1))
    assert await env.counter(CNT_FALSE_ALARMS) == 1
    assert await env.counter(CNT_REJECTS) == 0


@watched(20_000)
async def test_apb_reset_alone(dut):
    """presetn in mid-operation resets only the APB side."""
    env = await setup(dut, enable=True)
    await env.wr(AGC, 0x80030123)
    await env.wr(IRQ_ENABLE, 0x3FF)
    env.samples_on = True
    burst = await env.lock_burst(env.now - 300)

    # Leave a commit waiting behind the streaming burst
    cfg = model.default_config(env.build)
    cfg.tag = 0x77
    await env.program(cfg)
    await env.commit()
    await env.wait_commit()
    await env.wr(0x040, 0x99)
    counters = [await env.counter(i) for i in range(8)]
    watched = ["active_slot", "burst_active", "agc_target", "agc_step", "stall_timeout"]
    before = {name: int(getattr(dut, name).value) for name in watched}

    # Pulse presetn for three clocks
    dut.presetn.value = 0
    saw_not_ready = False
    for _ in range(6):
        await FallingEdge(dut.clk)
        dut.presetn.value = 0 if _ < 2 else 1
        for name in watched:
            assert int(getattr(dut, name).value) == before[name], f"{name} moved in presetn"
        assert dut.cut_valid.value == 0 and dut.burst_valid.value == 0
        saw_not_ready |= not dut.pready.value
    assert saw_not_ready, "pready must drop while presetn is in effect"
    await env.clocks(2)

    # Check which state went back to reset
    assert await env.rd(0x040) == 0
    assert await env.rd(IRQ_ENABLE) == 0 and await env.rd(IRQ_STATUS) == 0
    assert await env.rd(CTRL) == 1
    assert await env.rd(AGC) == 0x80030123
    for index in range(8):
        assert await env.counter(index) == counters[index]
    assert (await env.rd(STATUS)) & 2, "the waiting commit must survive presetn"
    log(dut, "presetn cleared shadow and interrupts, kept datapath state")

    # The waiting set applies once the burst has arrived
    while env.now < model.symbol_end(burst["time"], 128, 16, 15) + 4:
        await env.clocks(16)
    await env.clocks(4)
    assert env.active_tag() == 0x77
    assert (await env.rd(IRQ_STATUS)) & IRQ_APPLIED
    await env.done(burst)
    env.samples_on = False


@watched(20_000)
async def test_block_reset_alone(dut):
    """rst_n in mid-operation returns every state to reset."""
    env = await setup(dut, enable=True, samples=True)
    await env.lock_burst(env.now - 300)
    await env.lock_burst(env.now - 100)
    cfg = model.default_config(env.build)
    cfg.tag = 9
    await env.program(cfg)
    await env.commit()
    await env.candidate(env.now)
    await env.clocks(2)

    dut.rst_n.value = 0
    await ReadOnly()
    assert dut.pready.value == 0
    await env.clocks(3)
    assert dut.burst_active.value == 0 and dut.active_slot.value == 0
    dut.rst_n.value = 1
    await env.clocks(2)
    table = reset_table(env.build)
    for addr, value in sorted(table.items()):
        assert await env.rd(addr) == value, f"0x{addr:03x} not at reset after rst_n"
    await env.wr(CTRL, 1)
    burst = await env.lock_burst(env.now - 300)
    assert burst["id"] == 0, "burst ids restart at 0 after rst_n"
    await env.done(burst)
    env.samples_on = False
    log(dut, "rst_n restored every register and restarted the burst ids")


@watched(20_000)
async def test_access_after_reset(dut):
    """An access in the first cycle after each reset ends."""
    env = await setup(dut)
    for name in ("presetn", "rst_n"):
        for write in (False, True):
            await env.wr(DROP, 0x00050055)
            getattr(dut, name).value = 0
            await env.clocks(4)
            getattr(dut, name).value = 1
            # Wait for the first ready cycle and start the setup phase in it
            while True:
                await FallingEdge(dut.clk)
                await ReadOnly()
                if dut.pready.value:
                    break
            await Timer(1, unit="ps")
            if write:
                data, error, ready = await env.apb_raw(DROP, 0x00070077, write=True)
                assert (error, ready) == (0, 1)
                assert await env.rd(DROP) == 0x00070077
            else:
                expected = 0x00050055 if name == "presetn" else 0x00080100
                data, error, ready = await env.apb_raw(DROP)
                assert (data, error, ready) == (expected, 0, 1), f"{name}: read 0x{data:x}"
            log(dut, f"{'write' if write else 'read'} right after {name} completed")


@watched(20_000)
async def test_commit_across_block_reset(dut):
    """A commit started while rst_n is held completes in the first cycle after it and applies."""
    env = await setup(dut)
    dut.rst_n.value = 0
    await env.clocks(3)

    # Start the write in reset so that its access phase waits on pready
    dut.psel.value = 1
    dut.penable.value = 0
    dut.pwrite.value = 1
    dut.paddr.value = CTRL
    dut.pwdata.value = 0x3
    dut.pstrb.value = 0xF
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    assert dut.pready.value == 0, "pready must stay low while rst_n is held"
    await FallingEdge(dut.clk)
    assert dut.pready.value == 0, "pready must stay low while rst_n is held"

    # Release rst_n so that the next edge completes the access
    dut.rst_n.value = 1
    await ReadOnly()
    assert (int(dut.pready.value), int(dut.pslverr.value)) == (1, 0), "access must complete in the first cycle"
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    log(dut, "commit written in the first cycle after rst_n")

    # Check that the commit was taken, not refused as busy
    await env.wait_commit()
    await env.clocks(4)
    status = await env.rd(STATUS)
    assert status & 3 == 0, f"commit still pending, STATUS 0x{status:08x}"
    assert status >> 2 & 3 == 1 and status >> 4 & 0x1F == 0, f"commit not applied, STATUS 0x{status:08x}"
    assert await env.counter(CNT_REJECTS) == 0
    assert await env.rd(CTRL) & 1, "ENABLE from the same write must be set"
    log(dut, "the first-cycle commit applied the reset set")


@watched(500_000)
async def test_random_traffic(dut):
    """Commits at random cycles against overlapping bursts: one set per burst, cuts by the rule."""
    env = await setup(dut, enable=True, samples=True)
    rng = random.Random(21)
    configs = {0: model.default_config(env.build)}
    pending_done = []
    expected_cuts = []
    done_cycle = {}
    state = dict(running=True, commits=0)

    async def commits():
        tag = 0
        while state["running"]:
            await env.clocks(rng.randint(20, 1500))
            tag += 1
            cfg = model.legal_config(rng, env.build, tag=tag)
            cfg.fft_log2 = rng.randint(7, 8)
            size = 1 << cfg.fft_log2
            cfg.cp_len = rng.randint(size // 16, size // 4)
            cfg.occ_half = max(cfg.occ_half, 2 * cfg.pilot_pairs)
            cfg.det_plateau = min(cfg.det_plateau, model.plateau_limit(size, cfg.det_threshold))
            cfg.num_symbols = rng.randint(1, 10)
            if model.validate(cfg, env.build):
                cfg = model.default_config(env.build)
                cfg.tag = tag
                cfg.num_symbols = rng.randint(1, 10)
            configs[tag] = cfg
            await env.program(cfg)
            await env.commit()
            state["commits"] += 1
            while (await env.rd(STATUS)) & 1:
                await env.clocks(rng.randint(1, 40))

    async def dones():
        while state["running"] or pending_done:
            await env.clocks(1)
            due = [item for item in pending_done if item[0] <= env.now]
            for item in due:
                pending_done.remove(item)
                done_cycle[item[1]["id"]] = env.cycle
                await env.done(item[1])

    commit_task = cocotb.start_soon(commits())
    cocotb.start_soon(dones())
    previous = None
    for episode in range(70):
        await env.clocks(rng.choice([rng.randint(0, 300), rng.randint(1500, 5000)]))
        if rng.random() < 0.3:
            dut.armed.value = 1
            await env.clocks(rng.randint(1, 40))
            dut.armed.value = 0
        await env.candidate(env.now)
        if rng.random() < 0.2:
            await env.clocks(rng.randint(1, 30))
            await env.candidate(env.now)
        await env.clocks(rng.randint(10, 60))
        start = env.now - rng.randint(0, 300)
        if rng.random() < 0.1:
            await env.acq(start, locked=0)
            continue
        await env.acq(start)
        await env.clocks(rng.randint(10, 60))
        if rng.random() < 0.1:
            await env.fine(in_range=0)
            continue
        fine_cycle = env.cycle
        count = len(env.bursts)
        await env.fine(rng.getrandbits(32))
        await env.clocks(3)
        assert len(env.bursts) == count + 1
        burst = env.bursts[-1]
        cfg = configs[burst["tag"]]
        size = 1 << cfg.fft_log2

        # Predict the cut of the burst still streaming
        if previous is not None and done_cycle.get(previous["id"], fine_cycle + 1) >= fine_cycle:
            old = configs[previous["tag"]]
            keep = model.symbols_before(previous["start"], 1 << old.fft_log2, old.cp_len, old.num_symbols, start)
            if keep < old.num_symbols:
                expected_cuts.append(dict(id=previous["id"], last_valid=max(keep - 1, 0), none_valid=int(keep == 0)))
        previous = burst
        end = model.symbol_end(start, size, cfg.cp_len, cfg.num_symbols - 1)
        pending_done.append((end + rng.randint(-200, 400), burst))
        if episode % 10 == 0:
            log(dut, f"episode {episode}: {len(env.bursts)} bursts, {state['commits']} commits")

    state["running"] = False
    while pending_done:
        await env.clocks(50)
    await commit_task
    await env.clocks(20)
    assert env.active_tag() == max(configs), "the last commit must be active once traffic stops"
    assert not env.slot_faults, f"held slots changed: {env.slot_faults[:4]}"
    for burst in env.bursts:
        assert burst["tag"] == burst["cand_tag"], f"burst {burst['id']} ran on tag {burst['tag']}, candidate saw {burst['cand_tag']}"
    assert env.cuts == expected_cuts, f"cuts {env.cuts[:6]} expected {expected_cuts[:6]}"
    assert [b["id"] for b in env.bursts] == list(range(len(env.bursts)))
    assert await env.counter(CNT_REJECTS) == 0
    assert (await env.rd(STATUS)) >> 28 == 0, "every slot must be free after the last burst end"
    log(dut, f"{len(env.bursts)} bursts over {state['commits']} commits, {len(env.cuts)} cuts, one set per burst")


@watched(20_000)
async def test_power_and_clip_registers(dut):
    """ANT_POWERi follows the meter, CNT_CLIPSi counts clip events and clears with CLEAR."""
    env = await setup(dut)
    rng = random.Random(5)
    antennas = env.build.num_antennas

    # Read the window power of every antenna
    for _ in range(3):
        powers = [rng.getrandbits(16) for _ in range(antennas)]
        dut.ant_power.value = sum(p << (16 * a) for a, p in enumerate(powers))
        await env.clocks(1)
        for a in range(4):
            got = await env.rd(POWER + 4 * a)
            want = powers[a] if a < antennas else 0
            assert got == want, f"ANT_POWER{a} reads {got}, expected {want}"
    log(dut, f"ANT_POWER0..3 read the meter of {antennas} antennas, the rest read 0")

    # Count clip pulses, several antennas in one clock too
    counts = [0] * antennas
    for _ in range(200):
        bits = rng.getrandbits(antennas) if rng.random() < 0.5 else 0
        dut.clip_event.value = bits
        for a in range(antennas):
            counts[a] += bits >> a & 1
        await env.clocks(1)
    dut.clip_event.value = 0
    await env.clocks(1)
    for a in range(4):
        got = await env.counter(CNT_CLIPS + a)
        want = counts[a] if a < antennas else 0
        assert got == want, f"CNT_CLIPS{a} reads {got}, expected {want}"
    log(dut, f"clip counters read {counts}")

    # A read leaves the count, CLEAR zeroes it, and an event in the CLEAR cycle counts
    assert await env.counter(CNT_CLIPS) == counts[0]
    await env.apb_raw(CTRL, 0x4, write=True, during=dict(clip_event=1))
    assert await env.counter(CNT_CLIPS) == 1
    for a in range(1, antennas):
        assert await env.counter(CNT_CLIPS + a) == 0
    log(dut, "CLEAR zeroes the clip counters, an event in the same cycle counts on top")


@watched(60_000)
async def test_open_burst_limit(dut):
    """With eight bursts open a ninth lock is dropped as a missing lock, and a close makes room."""
    env = await setup(dut, enable=True, samples=True)
    await env.wr(IRQ_ENABLE, IRQ_MISSING)
    held = []
    for _ in range(OPEN_LIMIT):
        held.append(await env.lock_burst(env.now - 300))
    slots = (await env.rd(STATUS)) >> 28
    log(dut, f"{OPEN_LIMIT} bursts open, slot held mask 0x{slots:x}")
    assert int(dut.irq.value) == 0

    # Lock a ninth burst with every place taken
    count = len(env.bursts)
    start = env.now - 300
    await env.candidate(start)
    await env.clocks(20)
    await env.acq(start)
    await env.clocks(20)
    await env.fine(0x55)
    await env.clocks(4)
    assert len(env.bursts) == count, "a ninth open burst was admitted"
    assert await env.counter(CNT_MISSING_LOCKS) == 1
    assert (await env.rd(IRQ_STATUS)) & IRQ_MISSING
    assert (await env.rd(STATUS)) >> 16 & 7 == 0
    log(dut, "ninth lock dropped and counted as a missing lock")

    # Close the oldest and lock again
    await env.done(held.pop(0))
    held.append(await env.lock_burst(env.now - 300))
    assert held[-1]["id"] == OPEN_LIMIT
    for burst in held:
        await env.done(burst)
    await env.clocks(2)
    assert (await env.rd(STATUS)) >> 28 == 0, "every slot must be free after the last close"
    assert await env.counter(CNT_BURSTS) == OPEN_LIMIT + 1
    log(dut, "a close made room for the next burst, every slot freed at the end")
    env.samples_on = False


@watched(20_000)
async def test_drop_before_admission(dut):
    """An antenna dropped at the candidate, before admission, sets LB_RESULT.ANT_DROP of that burst."""
    env = await setup(dut, enable=True, samples=True)
    start = env.now - 300
    await env.candidate(start)
    dut.ant_dropped.value = 1
    await env.clocks(20)
    await env.acq(start)
    await env.clocks(20)
    await env.fine(0x77)
    await env.clocks(4)
    assert env.bursts, "burst not admitted"
    assert await env.counter(CNT_ANT_DROPS) == 1
    dut.ant_dropped.value = 0
    await env.done(env.bursts[-1])
    result = await env.rd(LB + 16)
    assert result >> 20 & 1 == 1, f"LB_RESULT 0x{result:08x} misses ANT_DROP"
    log(dut, "drop that rose before admission is kept in LB_RESULT.ANT_DROP")

    # A later burst without a drop starts clean
    second = await env.lock_burst(env.now - 300)
    await env.done(second)
    assert (await env.rd(LB + 16)) >> 20 & 1 == 0
    env.samples_on = False


@watched(60_000)
async def test_replay_fit_and_abort(dut):
    """Block-mode admission against the free store, a replay abort as a cut, and its collision with a live cut."""
    env = await setup(dut, enable=True, samples=True)
    await env.wr(IRQ_ENABLE, 0x3FF)
    cfg = model.default_config(env.build)
    cfg.tag = 0x31
    cfg.block_mode = 1
    cfg.num_symbols = 4
    cfg.ant_mask = 1
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x31:
        await env.clocks(16)
    need = (2 + 4) * 128 * 1

    # Exactly full fits, one sample over does not
    dut.store_free.value = need
    stored = await env.lock_burst(env.now - 300)
    assert (stored["emit"], stored["fallback"]) == (0, 0), stored
    await env.wr(IRQ_STATUS, 0x3FF)
    dut.store_free.value = need - 1
    fallback = await env.lock_burst(env.now - 300)
    assert (fallback["emit"], fallback["fallback"]) == (1, 1), fallback
    assert (await env.rd(IRQ_STATUS)) & IRQ_FALLBACK
    log(dut, f"block burst stored with {need} free samples, falls back with {need - 1}")

    # Turn a replay abort into a cut with replay set
    aborts = await env.counter(CNT_ABORTS)
    dropped = await env.counter(CNT_DROPPED)
    await env.wr(IRQ_STATUS, 0x3FF)
    await env.pulse(replay_abort_valid=1, replay_abort_burst=stored["id"], replay_abort_last=1,
                    replay_abort_dropped=2)
    await env.clocks(2)
    replay_cuts = [c for c in env.cut_log if c["replay"]]
    assert replay_cuts and replay_cuts[-1]["id"] == stored["id"], env.cut_log
    assert (replay_cuts[-1]["last_valid"], replay_cuts[-1]["none_valid"]) == (1, 0)
    assert await env.counter(CNT_ABORTS) == aborts + 1
    assert await env.counter(CNT_DROPPED) == dropped + 2
    assert await env.counter(CNT_REPLAY_TIMEOUTS) == 1
    assert (await env.rd(IRQ_STATUS)) & IRQ_ABORT
    log(dut, "replay abort became a replay cut, counted once")

    # Meet a live overflow cut in the same clock: the live cut goes first
    await env.pulse(overflow=1, overflow_id=fallback["id"], overflow_kind=2, overflow_symbol=1,
                    replay_abort_valid=1, replay_abort_burst=stored["id"], replay_abort_none=1,
                    replay_abort_dropped=4)
    await env.clocks(3)
    live, replay = env.cut_log[-2], env.cut_log[-1]
    assert (live["replay"], live["id"]) == (0, fallback["id"]), env.cut_log[-2:]
    assert (replay["replay"], replay["id"], replay["none_valid"]) == (1, stored["id"], 1), env.cut_log[-2:]
    assert replay["cycle"] == live["cycle"] + 1, env.cut_log[-2:]
    assert await env.counter(CNT_REPLAY_TIMEOUTS) == 2
    log(dut, "live cut first, replay cut one clock later")
    await env.done(stored)
    result = await env.rd(LB + 16)
    assert result >> 16 & 7 == 5 and result & 0x3FF == 0, f"stored burst: LB_RESULT 0x{result:08x}"
    await env.done(fallback)
    result = await env.rd(LB + 16)
    assert result >> 16 & 7 == 2 and result & 0x3FF == 1, f"fallback burst: LB_RESULT 0x{result:08x}"

    # A set of another geometry waiting behind a replay sends block bursts to successive mode
    dut.replay_pending.value = 1
    other = cfg.copy()
    other.tag = 0x32
    other.fft_log2 = 8
    other.cp_len = 32
    await env.program(other)
    await env.commit()
    await env.wait_commit()
    while env.now < model.symbol_end(fallback["time"], 128, 16, 3) + 4:
        await env.clocks(16)
    dut.store_free.value = 0x7FFF
    waiting = await env.lock_burst(env.now - 300)
    assert (waiting["emit"], waiting["fallback"]) == (1, 1), waiting
    assert (await env.rd(STATUS)) & 2, "the set of another geometry must still wait"
    log(dut, "block burst falls back while a set of another geometry waits")
    await env.done(waiting)
    while env.now < model.symbol_end(waiting["time"], 128, 16, 3) + 4:
        await env.clocks(16)
    dut.replay_pending.value = 0
    await env.clocks(4)
    assert env.active_tag() == 0x32
    env.samples_on = False


def play_ingress_drops(dut):
    """Drive ant_dropped as hm_ingress does: cleared in the clock after the activity is seen low."""
    drops = dict(value=0)

    async def ingress():
        seen_low = False
        while True:
            await FallingEdge(dut.clk)
            if seen_low:
                drops["value"] = 0
            dut.ant_dropped.value = drops["value"]
            seen_low = not dut.burst_active.value

    cocotb.start_soon(ingress())
    return drops


async def expect_frame_drop(dut, value, what):
    await ReadOnly()
    seen = int(dut.frame_drop.value)
    assert seen == value, f"{what}: frame drop set 0x{seen:x}, expected 0x{value:x}"
    await FallingEdge(dut.clk)


@watched(40_000)
async def test_drop_holds_to_burst_end(dut):
    """A drop holds for every frame of its burst, also for frames requested after the activity ends."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x21
    cfg.num_symbols = 4
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x21:
        await env.clocks(16)
    size, cp, symbols = 128, 16, 4
    env.auto_frames = False

    drops = play_ingress_drops(dut)

    async def expect_drop(value, what):
        await expect_frame_drop(dut, value, what)

    # Request the training frames and two data frames, then drop antenna 0
    first = await env.lock_burst(env.now - 300)
    for _ in range(4):
        await env.take_frame(first["id"])
    await expect_drop(0, "before the drop")
    drops["value"] = 0x1
    await env.clocks(2)
    await expect_drop(0x1, "after the drop")

    # Request data symbol 2 after the activity has ended
    while env.now < model.symbol_end(first["time"], size, cp, symbols - 1) + 4:
        await env.clocks(4)
    await env.clocks(8)
    assert not dut.burst_active.value and not dut.ant_dropped.value
    await expect_drop(0x1, "idle, two frames of the burst left")
    await env.take_frame(first["id"])
    await expect_drop(0x1, "idle, one frame of the burst left")
    log(dut, "drop of antenna 0 holds after the activity has ended")

    # Start the next burst after the first one's last sample, before its last frame is requested
    second = await env.lock_burst(env.now - 5)
    assert len(env.cuts) == 0, env.cuts
    assert dut.burst_active.value
    await expect_drop(0x1, "next burst locked, last frame of the first one left")
    await env.take_frame(first["id"])
    await env.clocks(1)
    await expect_drop(0, "next burst, antenna 0 back")
    drops["value"] = 0x2
    await env.clocks(2)
    await expect_drop(0x2, "next burst, antenna 1 dropped")
    log(dut, "last frame of the first burst kept the drop, the next burst uses antenna 0 again")

    # Cut the second burst at data symbol 1 with data symbol 0 still to request
    await env.take_frame(second["id"])
    await env.take_frame(second["id"])
    cuts = len(env.cuts)
    await env.pulse(overflow=1, overflow_id=second["id"], overflow_kind=2, overflow_symbol=1)
    await env.clocks(4)
    assert len(env.cuts) == cuts + 1 and env.cuts[-1]["last_valid"] == 0, env.cuts[-3:]
    assert not dut.burst_active.value
    await env.clocks(4)
    await expect_drop(0x2, "cut burst, data symbol 0 left")
    await env.take_frame(second["id"])
    await env.clocks(1)
    await expect_drop(0, "cut burst, every valid frame requested")
    log(dut, "a cut burst keeps its drop up to its last valid frame")

    await env.done(first)
    await env.done(second)
    env.samples_on = False


@watched(40_000)
async def test_replay_abort_then_overlap(dut):
    """A burst whose replay was aborted is not cut again by a burst that overlaps its last symbols."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x41
    cfg.block_mode = 1
    cfg.num_symbols = 4
    cfg.ant_mask = 1
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x41:
        await env.clocks(16)
    size, cp, symbols = 128, 16, 4
    dut.store_free.value = 0x4000
    stored = await env.lock_burst(env.now - 300)
    assert stored["emit"] == 0, stored
    dut.store_free.value = 0

    # Abort the replay once the live pass is over, with the abort record still to leave
    while env.now < model.symbol_end(stored["time"], size, cp, symbols - 1) + 4:
        await env.clocks(4)
    dropped = await env.counter(CNT_DROPPED)
    await env.pulse(replay_abort_valid=1, replay_abort_burst=stored["id"], replay_abort_last=0,
                    replay_abort_dropped=3)
    await env.clocks(2)
    assert [c["replay"] for c in env.cut_log] == [1], env.cut_log

    # Lock a burst that started inside the stored burst's last data symbol
    overlap = await env.lock_burst(model.symbol_end(stored["time"], size, cp, symbols - 2) + 20)
    await env.clocks(4)
    assert [c["replay"] for c in env.cut_log] == [1], f"stored burst cut again: {env.cut_log}"
    assert await env.counter(CNT_DROPPED) == dropped + 3
    assert await env.counter(CNT_ABORTS) == 1
    log(dut, "no preemption cut after the replay abort, dropped symbols counted once")
    await env.done(stored)
    await env.done(overlap)
    env.samples_on = False


@watched(40_000)
async def test_frame_drop_covers_mask(dut):
    """A drop set that covers the burst's mask reaches the frame scheduler whole, with no late-antenna fallback."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x23
    cfg.ant_mask = 0x3
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x23:
        await env.clocks(16)
    env.auto_frames = False
    drops = play_ingress_drops(dut)

    # Clip both antennas after the training frames and two data frames
    burst = await env.lock_burst(env.now - 300)
    for _ in range(4):
        await env.take_frame(burst["id"])
    drops["value"] = 0x3
    await env.clocks(1)
    await expect_frame_drop(dut, 0x3, "both antennas clipped")
    await env.clocks(4)
    assert [(c["id"], c["none_valid"]) for c in env.cut_log] == [(burst["id"], 1)], env.cut_log
    log(dut, "the whole drop set went to the scheduler and the burst was cut with none valid")
    drops["value"] = 0
    await env.done(burst)
    env.samples_on = False


@watched(40_000)
async def test_preemption_after_replay_abort(dut):
    """A burst that overlaps a stored burst after its replay abort cuts it again when it keeps fewer symbols."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x42
    cfg.block_mode = 1
    cfg.num_symbols = 4
    cfg.ant_mask = 1
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x42:
        await env.clocks(16)
    size, cp, symbols = 128, 16, 4
    dut.store_free.value = 0x4000
    stored = await env.lock_burst(env.now - 300)
    assert stored["emit"] == 0, stored
    dut.store_free.value = 0

    # Abort the replay after three symbols, with the abort record still to leave
    while env.now < model.symbol_end(stored["time"], size, cp, symbols - 1) + 4:
        await env.clocks(4)
    dropped = await env.counter(CNT_DROPPED)
    await env.pulse(replay_abort_valid=1, replay_abort_burst=stored["id"], replay_abort_slot=stored["slot"],
                    replay_abort_last=2, replay_abort_dropped=1)
    await env.clocks(2)
    assert [(c["replay"], c["last_valid"]) for c in env.cut_log] == [(1, 2)], env.cut_log

    # Lock a burst that started inside data symbol 1, which keeps one symbol
    overlap = await env.lock_burst(model.symbol_end(stored["time"], size, cp, 0) + 20)
    await env.clocks(4)
    got = [(c["id"], c["replay"], c["last_valid"], c["none_valid"]) for c in env.cut_log]
    assert got == [(stored["id"], 1, 2, 0), (stored["id"], 0, 0, 0)], f"cuts {got}"
    assert await env.counter(CNT_DROPPED) == dropped + 3
    assert await env.counter(CNT_ABORTS) == 2
    log(dut, "the preemption cut the aborted burst to one symbol, dropped symbols counted once")
    await env.done(stored)
    await env.done(overlap)
    env.samples_on = False


@watched(40_000)
async def test_drop_request_waits_over_cut(dut):
    """A frame request raised before a cut and taken after it still gets the burst's frozen drop set."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x22
    cfg.num_symbols = 4
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x22:
        await env.clocks(16)
    env.auto_frames = False
    drops = play_ingress_drops(dut)

    burst = await env.lock_burst(env.now - 300)
    for _ in range(3):
        await env.take_frame(burst["id"])
    drops["value"] = 0x1
    await env.clocks(2)

    # Hold the request of data symbol 1 while an overflow on it cuts the burst
    dut.frame_req_valid.value = 1
    dut.frame_req_id.value = burst["id"]
    await env.pulse(overflow=1, overflow_id=burst["id"], overflow_kind=2, overflow_symbol=1)
    await env.clocks(6)
    assert env.cuts and env.cuts[-1]["last_valid"] == 0, env.cuts
    assert not dut.burst_active.value and not dut.ant_dropped.value
    await expect_frame_drop(dut, 0x1, "request waiting past the cut")
    dut.frame_req_ready.value = 1
    await env.clocks(1)
    dut.frame_req_valid.value = 0
    dut.frame_req_ready.value = 0
    await env.clocks(1)
    await expect_frame_drop(dut, 0, "waiting request taken")
    log(dut, "the request taken after the cut kept the drop, then the burst left the table")
    await env.done(burst)
    env.samples_on = False


@watched(40_000)
async def test_cut_names_slot(dut):
    """A cut carries its burst's slot, also for a replay abort after another set became active."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x51
    cfg.block_mode = 1
    cfg.num_symbols = 4
    cfg.ant_mask = 1
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x51:
        await env.clocks(16)
    stored_slot = int(dut.active_slot.value)
    dut.store_free.value = 0x4000
    stored = await env.lock_burst(env.now - 300)
    assert stored["emit"] == 0 and stored["slot"] == stored_slot, stored
    dut.store_free.value = 0
    dut.replay_pending.value = 1

    # Activate a set of the same geometry while the replay is pending
    while env.now < model.symbol_end(stored["time"], 128, 16, 3) + 4:
        await env.clocks(4)
    cfg.tag = 0x52
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x52:
        await env.clocks(16)
    assert int(dut.active_slot.value) != stored_slot

    # Abort the replay and cut a live burst of the new set
    await env.pulse(replay_abort_valid=1, replay_abort_burst=stored["id"], replay_abort_slot=stored_slot,
                    replay_abort_none=1, replay_abort_dropped=4)
    await env.clocks(2)
    assert (env.cut_log[-1]["replay"], env.cut_log[-1]["slot"]) == (1, stored_slot), env.cut_log
    live = await env.lock_burst(env.now - 300)
    await env.pulse(overflow=1, overflow_id=live["id"], overflow_kind=2, overflow_symbol=1)
    await env.clocks(2)
    assert (env.cut_log[-1]["replay"], env.cut_log[-1]["slot"]) == (0, live["slot"]), env.cut_log
    log(dut, f"replay cut names slot {stored_slot}, live cut names slot {live['slot']}")
    dut.replay_pending.value = 0
    await env.done(stored)
    await env.done(live)
    env.samples_on = False


async def last_burst(env):
    """LB_ID, LB_START, LB_FREQ and LB_RESULT, decoded."""
    ident = await env.rd(LB)
    result = await env.rd(LB + 16)
    return dict(
        valid=ident >> 31,
        id=ident & 0xFF,
        start=await env.rd(LB + 4),
        freq=await env.rd(LB + 12),
        symbols=result & 0x3FF,
        cause=result >> 16 & 7,
        done=result >> 21 & 1,
        snr=result >> 24,
    )


@watched(60_000)
async def test_last_burst_after_preemption(dut):
    """LB_* name the last burst to close, so a preempted burst shows cause 1 once its abort record has left."""
    env = await setup(dut, enable=True, samples=True)
    size, cp, symbols = 128, 16, 16
    old = await env.lock_burst(env.now - 400, freq=0x1111)
    new_start = old["time"] + model.symbol_end(0, size, cp, 5) + 10
    while env.now < new_start + 2 * size:
        await env.clocks(1)
    expected = model.symbols_before(old["time"], size, cp, symbols, new_start)
    new = await env.lock_burst(new_start, freq=0x2222)
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=old["id"], last_valid=expected - 1, none_valid=0), env.cuts[-1]
    seen = await last_burst(env)
    assert seen["valid"] == 0, f"LB changed before any burst closed: {seen}"
    log(dut, f"burst {new['id']} preempted burst {old['id']} after {expected} symbols")

    # The preempted burst's abort record leaves first
    await env.done(old, snr=0x21)
    seen = await last_burst(env)
    want = dict(valid=1, id=old["id"], start=old["start"], freq=0x1111, symbols=expected, cause=1, done=1, snr=0x21)
    assert seen == want, f"after the old burst closed: {seen}, expected {want}"
    log(dut, f"LB_RESULT shows cause 1 and {expected} symbols for burst {old['id']}")

    # The new burst closes later and replaces it
    await env.done(new, snr=0x30)
    seen = await last_burst(env)
    want = dict(valid=1, id=new["id"], start=new["start"], freq=0x2222, symbols=symbols, cause=0, done=1, snr=0x30)
    assert seen == want, f"after the new burst closed: {seen}, expected {want}"
    log(dut, "the burst that cut in shows cause 0 once it closes")

    # Bursts that close out of admission order each show their own statistics
    first = await env.lock_burst(env.now - 300, freq=0x3333)
    while env.now < model.symbol_end(first["time"], size, cp, symbols - 1) + 4:
        await env.clocks(16)
    second = await env.lock_burst(env.now - 300, freq=0x4444)
    await env.done(second)
    assert (await last_burst(env))["freq"] == 0x4444
    await env.done(first)
    assert (await last_burst(env))["freq"] == 0x3333
    log(dut, "bursts closing out of order keep their own last-burst values")
    env.samples_on = False


@watched(80_000)
async def test_preemption_after_cut(dut):
    """A preemption cuts a burst that an antenna loss, an overflow or the timeout cut before, if it keeps fewer."""
    env = await setup(dut, enable=True, samples=True)
    size, cp, symbols = 128, 16, 16
    full_mask = (1 << env.build.num_antennas) - 1

    async def counters():
        return dict(aborts=await env.counter(CNT_ABORTS), dropped=await env.counter(CNT_DROPPED))

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    async def preempt(old, first_kept, new_start, what):
        """Lock a burst at new_start and check the second cut of old against the first one."""
        before = await counters()
        cuts = len(env.cut_log)
        await wait_until(new_start + 2 * size)
        new = await env.lock_burst(new_start)
        await env.clocks(2)
        kept = model.symbols_before(old["time"], size, cp, symbols, new_start)
        after = await counters()
        if kept < first_kept:
            got = env.cut_log[cuts:]
            assert [(c["id"], c["last_valid"], c["none_valid"], c["replay"]) for c in got] == [
                (old["id"], max(kept - 1, 0), int(kept == 0), 0)], f"{what}: cuts {got}"
            assert after == dict(aborts=before["aborts"] + 1, dropped=before["dropped"] + first_kept - kept), (
                f"{what}: counters {after} from {before}")
            cause, count = 1, kept
        else:
            assert len(env.cut_log) == cuts, f"{what}: a preemption that keeps more must not cut, {env.cut_log[cuts:]}"
            assert after == before, f"{what}: counters {after} from {before}"
            cause, count = None, first_kept
        log(dut, f"{what}: first cut kept {first_kept}, preemption keeps {kept}")
        await env.done(old)
        seen = await last_burst(env)
        if cause is not None:
            assert (seen["id"], seen["cause"], seen["symbols"]) == (old["id"], cause, count), f"{what}: {seen}"
        else:
            assert (seen["id"], seen["symbols"]) == (old["id"], count), f"{what}: {seen}"
        await env.done(new)
        await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 20)

    # Antenna loss keeps the symbols that arrived before the drop
    old = await env.lock_burst(env.now - 300)
    drop_time = model.symbol_end(old["time"], size, cp, 9) + 50
    await wait_until(drop_time)
    dut.ant_dropped.value = full_mask
    await env.clocks(4)
    first_kept = model.symbols_before(old["time"], size, cp, symbols, drop_time + 1)
    assert env.cut_log[-1]["id"] == old["id"] and env.cut_log[-1]["last_valid"] == first_kept - 1, env.cut_log[-1]
    dut.ant_dropped.value = 0
    await env.clocks(2)
    await preempt(old, first_kept, model.symbol_end(old["time"], size, cp, 5) + 10, "antenna loss")

    # Overflow of data symbol 9 keeps symbols 0 to 8
    old = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(old["time"], size, cp, 9) + 10)
    await env.pulse(overflow=1, overflow_id=old["id"], overflow_kind=2, overflow_symbol=9)
    await env.clocks(2)
    assert env.cut_log[-1]["id"] == old["id"] and env.cut_log[-1]["last_valid"] == 8, env.cut_log[-1]
    await preempt(old, 9, model.symbol_end(old["time"], size, cp, 5) + 10, "overflow")

    # Burst timeout after the input stops in data symbol 10
    await env.wr(BURST_TIMEOUT, 100)
    old = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(old["time"], size, cp, 9) + 30)
    env.samples_on = False
    stop = env.now
    await env.clocks(110)
    first_kept = model.symbols_before(old["time"], size, cp, symbols, stop + 1)
    assert env.cut_log[-1]["id"] == old["id"] and env.cut_log[-1]["last_valid"] == first_kept - 1, env.cut_log[-1]
    env.samples_on = True
    await env.wr(BURST_TIMEOUT, 0)
    await preempt(old, first_kept, model.symbol_end(old["time"], size, cp, 4) + 60, "timeout")

    # An overflow cut that kept 3 symbols stays when the preemption would keep 9
    old = await env.lock_burst(env.now - 300)
    await env.pulse(overflow=1, overflow_id=old["id"], overflow_kind=2, overflow_symbol=3)
    await env.clocks(2)
    assert env.cut_log[-1]["id"] == old["id"] and env.cut_log[-1]["last_valid"] == 2, env.cut_log[-1]
    await preempt(old, 3, model.symbol_end(old["time"], size, cp, 8) + 10, "preemption keeping more")

    # A lock in the clock in which the cut burst closes leaves it alone
    old = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(old["time"], size, cp, 9) + 10)
    await env.pulse(overflow=1, overflow_id=old["id"], overflow_kind=2, overflow_symbol=9)
    await env.clocks(2)
    new_start = model.symbol_end(old["time"], size, cp, 5) + 10
    await env.candidate(new_start)
    await env.clocks(20)
    await env.acq(new_start)
    await env.clocks(20)
    before = await counters()
    cuts = len(env.cut_log)
    env.live.pop(old["id"], None)
    env.frame_queue = [entry for entry in env.frame_queue if entry["id"] != old["id"]]
    await env.pulse(fine_valid=1, fine_in_range=1, fine_freq=0x77, burst_done=1, done_id=old["id"],
                    done_slot=old["slot"])
    await env.clocks(4)
    assert len(env.cut_log) == cuts, f"a burst closing in the clock of the lock was cut: {env.cut_log[cuts:]}"
    assert await counters() == before
    seen = await last_burst(env)
    assert (seen["id"], seen["cause"], seen["symbols"]) == (old["id"], 2, 9), seen
    log(dut, "a burst that closed in the clock of the lock kept its overflow cut")
    await env.done(env.bursts[-1])
    env.samples_on = False


@watched(40_000)
async def test_new_burst_leaves_earlier_clip_drop(dut):
    """A burst admitted while an earlier one is active is not cut for the earlier burst's clip drop."""
    env = await setup(dut, enable=True, samples=True)
    cfg = model.default_config(env.build)
    cfg.tag = 0x51
    cfg.ant_mask = 0x3
    await env.program(cfg)
    await env.commit()
    while env.active_tag() != 0x51:
        await env.clocks(16)
    size, cp, symbols = 128, 16, 16

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    # Clip antenna 0 in data symbol 3 of the earlier burst
    old = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(old["time"], size, cp, 3) + 20)
    dut.ant_dropped.value = 0x1
    await env.clocks(4)
    assert not env.cut_log, env.cut_log

    # Start the next burst in data symbol 10, whose start clears the clip drop as hm_ingress does
    new_start = model.symbol_end(old["time"], size, cp, 9) + 60
    await wait_until(new_start + 2 * size)
    await env.candidate(new_start)
    await env.clocks(2)
    dut.ant_dropped.value = 0

    # Make antenna 1 late before the lock, which loses both antennas of the earlier burst
    await env.clocks(10)
    late_time = env.now
    dut.ant_dropped.value = 0x2
    dut.ant_late.value = 0x2
    await env.clocks(10)
    first_kept = model.symbols_before(old["time"], size, cp, symbols, late_time + 1)
    assert [(c["id"], c["last_valid"]) for c in env.cut_log] == [(old["id"], first_kept - 1)], env.cut_log
    assert dut.burst_active.value
    log(dut, f"late antenna 1 cut the earlier burst to {first_kept} symbols before the lock")

    # Lock the next burst, which cuts the earlier one again and keeps antenna 0
    await env.acq(new_start)
    await env.clocks(20)
    await env.fine(0x77)
    await env.clocks(4)
    new = env.bursts[-1]
    assert new["id"] != old["id"], "burst not admitted"
    kept = model.symbols_before(old["time"], size, cp, symbols, new_start)
    assert kept == 10 < first_kept, (kept, first_kept)
    assert [(c["id"], c["last_valid"], c["none_valid"]) for c in env.cut_log[1:]] == [(old["id"], kept - 1, 0)], (
        f"cuts after the lock: {env.cut_log[1:]}")
    assert await env.counter(CNT_ABORTS) == 2
    assert await env.counter(CNT_DROPPED) == symbols - kept
    log(dut, "the lock cut the earlier burst again and left the new one whole")

    # Let the new burst arrive whole with only antenna 1 dropped
    await env.done(old)
    await wait_until(model.symbol_end(new_start, size, cp, symbols - 1) + 20)
    assert len(env.cut_log) == 2, f"new burst cut: {env.cut_log[2:]}"
    await env.done(new)
    dut.ant_dropped.value = 0
    dut.ant_late.value = 0
    env.samples_on = False


@watched(40_000)
async def test_status_drops_after_dropped_candidate(dut):
    """STATUS.ANT_DROPPED keeps the streamed burst's clip drop across a candidate that is dropped."""
    env = await setup(dut, enable=True, samples=True)
    size, cp = 128, 16

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    async def status_drops():
        return (await env.rd(STATUS)) >> 20 & 0xF

    # Clip antenna 0 in data symbol 3 of the burst
    burst = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(burst["time"], size, cp, 3) + 20)
    dut.ant_dropped.value = 0x1
    await env.clocks(4)
    assert await status_drops() == 0x1

    # A candidate clears the clip drops of hm_ingress and the burst keeps its own
    await env.candidate(model.symbol_end(burst["time"], size, cp, 5))
    await env.clocks(2)
    dut.ant_dropped.value = 0
    await env.clocks(4)
    assert await status_drops() == 0x1, "the streamed burst's clip drop vanished at the candidate"
    log(dut, "a pending candidate left the streamed burst's drop in STATUS")

    # The candidate is a false alarm and the streamed burst still leaves antenna 0 out
    await env.pulse(false_alarm=1)
    await env.clocks(4)
    assert await status_drops() == 0x1, "the streamed burst's clip drop vanished after the false alarm"
    log(dut, "after the false alarm STATUS still shows the streamed burst's drop")

    # The drops clear after the burst's activity falls
    await wait_until(model.symbol_end(burst["time"], size, cp, 15) + 10)
    assert not dut.burst_active.value
    assert await status_drops() == 0
    await env.done(burst)
    env.samples_on = False


@watched(60_000)
async def test_cut_follows_window_shifts(dut):
    """Symbol tracking and the preemption cut add the shifts that the burst's live frame requests carry."""
    env = await setup(dut, enable=True, samples=True)
    size, cp, symbols = 128, 16, 16
    env.auto_frames = False

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    async def shifted_burst(steps):
        """Lock a burst and take its CES frames and one data frame per step with that window shift."""
        burst = await env.lock_burst(env.now - 300)
        await env.take_frame(burst["id"], kind=0, prefix=cp - 4)
        await env.take_frame(burst["id"], kind=1, prefix=cp)
        for step in steps:
            await env.take_frame(burst["id"], kind=2, prefix=cp + step)
        return burst

    # Windows moved later by 6 samples lose the symbol that ends 3 samples before the new start
    for steps, offset in (([1, 1, 2, 0, 2], 3), ([-1, -1, -2, 0, -2], -3)):
        sigma = sum(steps)
        old = await shifted_burst(steps)
        new_start = model.symbol_end(old["time"], size, cp, 7) + offset
        await wait_until(new_start + 2 * size)
        cuts = len(env.cut_log)
        new = await env.lock_burst(new_start)
        await env.clocks(2)
        kept = model.symbols_before(old["time"] + sigma, size, cp, symbols, new_start)
        unshifted = model.symbols_before(old["time"], size, cp, symbols, new_start)
        assert kept != unshifted
        got = [(c["id"], c["last_valid"]) for c in env.cut_log[cuts:]]
        assert got == [(old["id"], kept - 1)], f"shift sum {sigma}: cuts {got}, expected {kept} kept"
        log(dut, f"shift sum {sigma}: preemption kept {kept} symbols where the unshifted end gives {unshifted}")
        await env.done(old)
        await env.done(new)
        await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 20)

    # Burst activity ends after the shifted end of the last data symbol
    burst = await shifted_burst([2, 2, 2])
    last_end = model.symbol_end(burst["time"], size, cp, symbols - 1)
    await wait_until(last_end + 3)
    assert dut.burst_active.value, "burst activity fell at the unshifted end"
    await wait_until(last_end + 6 + 4)
    assert not dut.burst_active.value, "burst activity still high after the shifted end"
    log(dut, "burst activity fell after the last symbol moved 6 samples later")

    # Request the rest of the frames after the fall with the most late shifts the bound allows
    for step in [1, 0, 1, 0, 1, 0, 1] + [0] * (symbols - 10):
        await env.take_frame(burst["id"], kind=2, prefix=cp + step)
    assert not dut.burst_active.value, "late shifts raised burst activity again"
    log(dut, "four shifts landed on frames requested after the fall")
    await env.done(burst)
    env.samples_on = False


@watched(40_000)
async def test_rotation_check(dut):
    """A failed rotation check aborts the streaming burst before any symbol, with cause 6 and its counter."""
    env = await setup(dut, enable=True, samples=True)
    await env.wr(IRQ_ENABLE, 0x3FF)
    symbols = 16

    burst = await env.lock_burst(env.now - 300)
    await env.wr(IRQ_STATUS, 0x3FF)
    await env.pulse(rotation_fail_valid=1, rotation_fail_burst=burst["id"])
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=burst["id"], last_valid=0, none_valid=1), env.cuts[-1]
    assert await env.counter(CNT_ROTATION_FAILS) == 1
    assert await env.counter(CNT_ABORTS) == 1
    assert await env.counter(CNT_DROPPED) == symbols
    assert (await env.rd(IRQ_STATUS)) & IRQ_ABORT
    await env.done(burst)
    seen = await last_burst(env)
    assert (seen["id"], seen["symbols"], seen["cause"]) == (burst["id"], 0, 6), seen
    log(dut, "rotation check failure cut the burst with none valid and cause 6")

    # A failure for a burst that is not streaming counts but cuts nothing
    cuts = len(env.cut_log)
    burst = await env.lock_burst(env.now - 300)
    await env.pulse(rotation_fail_valid=1, rotation_fail_burst=(burst["id"] + 5) & 0xFF)
    await env.clocks(3)
    assert len(env.cut_log) == cuts, env.cut_log[-1]
    assert await env.counter(CNT_ROTATION_FAILS) == 2

    # The check wins over an overflow in the same clock
    await env.pulse(rotation_fail_valid=1, rotation_fail_burst=burst["id"], overflow=1, overflow_id=burst["id"],
                    overflow_kind=2, overflow_symbol=3)
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=burst["id"], last_valid=0, none_valid=1), env.cuts[-1]
    assert len(env.cut_log) == cuts + 1
    await env.done(burst)
    assert (await last_burst(env))["cause"] == 6
    assert await env.counter(CNT_ROTATION_FAILS) == 3
    log(dut, "a failure for another burst only counts, and the check names the cut over an overflow")
    env.samples_on = False


@watched(20_000)
async def test_replay_status_and_chest_errors(dut):
    """REPLAY_STATUS follows the free store space and the pending flag, CNT_CHEST_ERRORS counts error pulses."""
    env = await setup(dut)
    for free, pending in ((16384, 0), (0x7FFF, 1), (123, 1), (0, 0)):
        dut.store_free.value = free
        dut.replay_pending.value = pending
        await env.clocks(1)
        word = await env.rd(REPLAY_STATUS)
        assert word == free | pending << 16, f"REPLAY_STATUS 0x{word:08x} for free {free}, pending {pending}"
    await env.wr(REPLAY_STATUS, 1, error=True)
    log(dut, "REPLAY_STATUS shows STORE_FREE and REPLAY_PENDING and rejects writes")

    for _ in range(3):
        await env.pulse(chest_error=1)
        await env.clocks(1)
    assert await env.counter(CNT_CHEST_ERRORS) == 3
    await env.wr(CTRL, 0x4)
    assert await env.counter(CNT_CHEST_ERRORS) == 0
    log(dut, "CNT_CHEST_ERRORS counts every error pulse and clears")


@watched(80_000)
async def test_ignored_cut_not_counted(dut):
    """A cut that hm_eq reports as ignored changes no counter, interrupt or last-burst value."""
    env = await setup(dut, enable=True, samples=True)
    size, cp, symbols = 128, 16, 16
    await env.wr(IRQ_ENABLE, IRQ_ABORT)

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    async def counters():
        return dict(aborts=await env.counter(CNT_ABORTS), dropped=await env.counter(CNT_DROPPED),
                    timeouts=await env.counter(CNT_REPLAY_TIMEOUTS))

    # Cut by an overflow of data symbol 9, counted
    old = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(old["time"], size, cp, 9) + 10)
    await env.pulse(overflow=1, overflow_id=old["id"], overflow_kind=2, overflow_symbol=9)
    await env.clocks(3)
    assert await counters() == dict(aborts=1, dropped=symbols - 9, timeouts=0)
    assert await env.rd(IRQ_STATUS) & IRQ_ABORT
    await env.wr(IRQ_STATUS, IRQ_ABORT)
    log(dut, "the overflow cut keeps 9 symbols and counts once")

    # The abort record has entered the readout, so hm_eq ignores the preemption that follows
    env.ignored_ids.add(old["id"])
    cuts = len(env.cut_log)
    new_start = model.symbol_end(old["time"], size, cp, 4) + 10
    await wait_until(new_start + 2 * size)
    new = await env.lock_burst(new_start)
    await env.clocks(3)
    got = [(c["id"], c["last_valid"]) for c in env.cut_log[cuts:]]
    assert got == [(old["id"], 4)], f"the preemption did not cut the burst again: {got}"
    assert await counters() == dict(aborts=1, dropped=symbols - 9, timeouts=0), "an ignored cut was counted"
    assert not await env.rd(IRQ_STATUS) & IRQ_ABORT, "an ignored cut set BURST_ABORT"
    await env.done(old)
    seen = await last_burst(env)
    assert (seen["id"], seen["cause"], seen["symbols"]) == (old["id"], 2, 9), f"LB after an ignored cut: {seen}"
    log(dut, "the ignored preemption left CNT_ABORTS, CNT_DROPPED_SYMBOLS, BURST_ABORT and LB_RESULT alone")

    # An ignored replay abort after a counted overflow cut counts no replay timeout either
    await wait_until(model.symbol_end(new["time"], size, cp, 5) + 10)
    await env.pulse(overflow=1, overflow_id=new["id"], overflow_kind=2, overflow_symbol=5)
    await env.clocks(3)
    dropped = 2 * symbols - 9 - 5
    assert await counters() == dict(aborts=2, dropped=dropped, timeouts=0)
    env.ignored_ids.add(new["id"])
    await env.pulse(replay_abort_valid=1, replay_abort_burst=new["id"], replay_abort_slot=new["slot"],
                    replay_abort_last=1, replay_abort_dropped=3)
    await env.clocks(3)
    assert env.cut_log[-1]["replay"] == 1 and env.cut_log[-1]["id"] == new["id"], env.cut_log[-1]
    assert await counters() == dict(aborts=2, dropped=dropped, timeouts=0), "an ignored replay abort was counted"
    await env.done(new)
    seen = await last_burst(env)
    assert (seen["id"], seen["cause"], seen["symbols"]) == (new["id"], 2, 5), f"LB after an ignored abort: {seen}"
    log(dut, "an ignored replay abort counted nothing")

    # A counted cut whose report meets the burst's close in one clock still reaches the last-burst values
    third = await env.lock_burst(env.now - 300)
    await wait_until(model.symbol_end(third["time"], size, cp, 6) + 10)
    dut.overflow.value = 1
    dut.overflow_id.value = third["id"]
    dut.overflow_kind.value = 2
    dut.overflow_symbol.value = 6
    while True:
        await RisingEdge(dut.clk)
        await ReadOnly()
        if dut.cut_valid.value:
            break
    await FallingEdge(dut.clk)
    dut.overflow.value = 0
    # The report follows the cut by one clock, so the close is driven in the clock after the cut
    await FallingEdge(dut.clk)
    env.live.pop(third["id"], None)
    env.frame_queue = [entry for entry in env.frame_queue if entry["id"] != third["id"]]
    await env.pulse(burst_done=1, done_id=third["id"], done_slot=third["slot"])
    seen = await last_burst(env)
    assert (seen["id"], seen["cause"], seen["symbols"]) == (third["id"], 2, 6), f"LB with the close beside the report: {seen}"
    assert await counters() == dict(aborts=3, dropped=dropped + symbols - 6, timeouts=0)
    log(dut, "a cut counted in the clock of its burst's close shows in LB_RESULT")
    env.samples_on = False


@watched(40_000)
async def test_replay_timeout_limit(dut):
    """REPLAY_TIMEOUT reaches hm_replay raised to (n_act + 2) N + 256 of the active set, and 0 stays off."""
    env = await setup(dut)
    full = (1 << env.build.num_antennas) - 1

    async def check(value, limit):
        await env.wr(REPLAY_TIMEOUT, value)
        await env.clocks(2)
        assert await env.rd(REPLAY_TIMEOUT) == value, "REPLAY_TIMEOUT does not read back as written"
        got = int(dut.replay_timeout.value)
        assert got == effective_timeout(value, limit), f"REPLAY_TIMEOUT {value} gives {got}, limit {limit}"

    limit = replay_limit(7, full)
    for value in (limit, limit - 1, 1, 0, limit + 1):
        await check(value, limit)
    log(dut, f"N = 128 with mask 0x{full:x}: limit {limit}, {limit - 1} raised to it, 0 off")

    # A set with another geometry moves the limit once it is active
    cfg = model.default_config(env.build)
    cfg.fft_log2 = 9
    cfg.cp_len = 32
    cfg.ant_mask = 1
    cfg.tag = 0x5A
    await env.program(cfg)
    await env.commit(enable=0)
    while env.active_tag() != 0x5A:
        await env.clocks(8)
    limit = replay_limit(9, 1)
    await env.clocks(2)
    assert int(dut.replay_timeout.value) == limit, "the active set's limit did not apply to the held value"
    for value in (limit, limit - 1, 0):
        await check(value, limit)
    log(dut, f"N = 512 with one antenna: limit {limit}, {limit - 1} raised to it, 0 off")


@watched(80_000)
async def test_weak_lock_guard(dut):
    """A lock with a weak detector metric inside an uncut record is dropped as a missing lock, a comparable one or a
    cut record lets it in."""
    env = await setup(dut, enable=True, samples=True)
    await env.wr(IRQ_ENABLE, 0x3FF)
    size, cp, symbols = 128, 16, 16
    strong = 0xF000

    # Acquisition metrics of a burst and of a lock in its data symbol 0 in the four-tap channel
    record_acq, own_acq = 11762, 9809

    async def wait_until(time):
        while env.now < time:
            await env.clocks(1)

    async def try_lock(start, metric, fine_gap=20, acq_metric=0):
        """Take a candidate of detector metric `metric` through acquisition and fine; return the burst it admits, or
        None."""
        count = len(env.bursts)
        await env.candidate(start, metric)
        await env.clocks(20)
        await env.acq(start, metric=acq_metric)
        await env.clocks(fine_gap)
        await env.fine(0x777)
        await env.clocks(24)
        if len(env.bursts) == count:
            return None
        env.bursts[-1]["time"] = start
        return env.bursts[-1]

    async def check_refused(old, start, metric, what, fine_gap=20, to_end=None, acq_metric=0):
        cuts = len(env.cut_log)
        missing = await env.counter(CNT_MISSING_LOCKS)
        admitted = await env.counter(CNT_BURSTS)
        await env.wr(IRQ_STATUS, 0x3FF)
        assert model.lock_refused(metric, strong, start - old["time"], size, to_end)
        assert await try_lock(start, metric, fine_gap, acq_metric) is None, f"{what}: the weak lock was admitted"
        assert len(env.cut_log) == cuts, f"{what}: the weak lock cut {env.cut_log[cuts:]}"
        assert await env.counter(CNT_MISSING_LOCKS) == missing + 1, f"{what}: not counted as a missing lock"
        assert await env.counter(CNT_BURSTS) == admitted
        irq = await env.rd(IRQ_STATUS)
        assert irq & IRQ_MISSING and not irq & (IRQ_ADMITTED | IRQ_ABORT), f"{what}: IRQ_STATUS 0x{irq:x}"
        log(dut, f"{what}: detector metric {metric} against {strong}, acquisition metric {acq_metric} against "
                 f"{record_acq}, dropped as a missing lock")

    # A weak lock in the data symbols of a strong record is refused, with the record kept whole
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    inside = old["time"] + model.symbol_end(0, size, cp, 3)
    await wait_until(inside + 2 * size)
    await check_refused(old, inside, strong // 2 - 1, "own data symbol")

    # The same while the cut search is still running when the fine estimate comes
    ahead = old["time"] + model.symbol_end(0, size, cp, 12)
    await check_refused(old, ahead, 0x0100, "refused after the cut search", fine_gap=0)

    # Only the detector metric counts, so a lock just over the detection threshold is refused even with most of the
    # record's acquisition metric
    await check_refused(old, inside + 5, 0x2100, "own data symbol with a strong acquisition metric", acq_metric=own_acq)

    # Half of the record's detector metric is enough whatever the acquisition metric, and the preemption cuts as before
    new = await try_lock(inside + 10, strong // 2, acq_metric=0x0100)
    assert new is not None, "a lock at half the record's detector metric was refused"
    kept = model.symbols_before(old["time"], size, cp, symbols, inside + 10)
    assert env.cuts[-1] == dict(id=old["id"], last_valid=kept - 1, none_valid=0), env.cuts[-1]
    log(dut, f"detector metric {strong // 2} with acquisition metric 0x0100 preempts the record, which keeps {kept} "
             "symbols")
    await env.done(old)
    await env.done(new)
    await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 2)

    # Before 5N/2 after the record's start, where a new burst cuts its training block, the guard is off
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    boundary = old["time"] + model.guard_offset(size)
    await wait_until(boundary + 2 * size)
    await check_refused(old, boundary, 0x0100, "first vector of the record's own symbols")
    new = await try_lock(boundary - 1, 0x0100)
    assert new is not None, "a weak lock before the record's own symbols was refused"
    assert env.cuts[-1] == dict(id=old["id"], last_valid=0, none_valid=1), env.cuts[-1]
    log(dut, "a weak lock one vector before the own symbols preempts the record with none valid")
    await env.done(old)
    await env.done(new)
    await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 2)

    # A weak lock that cuts nothing is admitted beside the open record
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    await wait_until(model.symbol_end(old["time"], size, cp, symbols - 1) + 2 * size)
    cuts = len(env.cut_log)
    after = await try_lock(model.symbol_end(old["time"], size, cp, symbols - 1) + 1, 0x0100)
    assert after is not None and len(env.cut_log) == cuts, "a weak lock after the record's end was refused"
    log(dut, "a weak lock after the record's last symbol is admitted and cuts nothing")
    await env.done(old)
    await env.done(after)
    await wait_until(model.symbol_end(after["time"], size, cp, symbols - 1) + 2)

    # The next burst can lock a few vectors early, in the last N vectors of the last symbol, and
    # then preempts that symbol whatever its metric, while a lock one vector earlier is refused
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    last_end = model.symbol_end(old["time"], size, cp, symbols - 1)
    await wait_until(last_end + 2 * size)
    await check_refused(old, last_end - size - 1, 0x0100, "lock before the last N vectors", to_end=size + 1)
    assert not model.lock_refused(0x0100, strong, last_end - size - old["time"], size, size)
    cuts = len(env.cut_log)
    new = await try_lock(last_end - size, 0x0100)
    assert new is not None, "a weak lock in the last N vectors of the last symbol was refused"
    assert env.cuts[-1] == dict(id=old["id"], last_valid=symbols - 2, none_valid=0), env.cuts[-1]
    log(dut, "a weak lock in the last N vectors of the last symbol preempts that symbol")
    await env.done(old)
    await env.done(new)
    await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 2)

    # A closed record still refuses a weak lock in its own symbols, until 4N vectors after its end
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    last_end = model.symbol_end(old["time"], size, cp, symbols - 1)
    await wait_until(last_end + 2 * size)
    await env.done(old)
    await env.clocks(4)
    await check_refused(old, last_end - 3 * size, 0x0100, "own symbol of a closed record", to_end=3 * size,
                        acq_metric=own_acq)
    cuts = len(env.cut_log)
    await wait_until(last_end + (size + cp) + 4 * size + 2)
    lapsed = await try_lock(last_end - 3 * size, 0x0100)
    assert lapsed is not None and len(env.cut_log) == cuts, "the guard of a closed record did not lapse"
    log(dut, "4N vectors after the end of a closed record its guard has lapsed")
    await env.done(lapsed)
    await env.clocks(4)

    # The last N vectors of a closed record's last symbol are left out as for an open one
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    last_end = model.symbol_end(old["time"], size, cp, symbols - 1)
    await wait_until(last_end + 2 * size)
    await env.done(old)
    await env.clocks(4)
    late = await try_lock(last_end - size, 0x0100)
    assert late is not None and len(env.cut_log) == cuts, "a weak lock in the closed record's tail was refused"
    log(dut, "a weak lock in the last N vectors of a closed record is admitted and cuts nothing")
    await env.done(late)
    await env.clocks(4)

    # A record cut before protects nothing: the weak lock cuts it again
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    await env.pulse(overflow=1, overflow_id=old["id"], overflow_kind=2, overflow_symbol=9)
    await env.clocks(2)
    assert env.cuts[-1] == dict(id=old["id"], last_valid=8, none_valid=0)
    inside = old["time"] + model.symbol_end(0, size, cp, 4)
    await wait_until(inside + 2 * size)
    new = await try_lock(inside, 0x0100)
    assert new is not None, "a weak lock was refused by a record cut before"
    kept = model.symbols_before(old["time"], size, cp, symbols, inside)
    assert env.cuts[-1] == dict(id=old["id"], last_valid=kept - 1, none_valid=0), env.cuts[-1]
    await env.done(old)
    seen = await last_burst(env)
    assert (seen["id"], seen["cause"], seen["symbols"]) == (old["id"], 1, kept), seen
    log(dut, f"a weak lock preempts a record cut by an overflow, which keeps {kept} symbols")
    await env.done(new)
    await wait_until(model.symbol_end(new["time"], size, cp, symbols - 1) + 2)

    # The same after a coherence-check cut, which keeps nothing, so the lock cuts nothing more
    old = await env.lock_burst(env.now - 300, metric=record_acq, det_metric=strong)
    await env.pulse(rotation_fail_valid=1, rotation_fail_burst=old["id"])
    await env.clocks(2)
    cuts = len(env.cut_log)
    new = await try_lock(old["time"] + model.symbol_end(0, size, cp, 0) + 40, 0x0100)
    assert new is not None and len(env.cut_log) == cuts, "a weak lock was refused by a record cut by the check"
    log(dut, "a weak lock is admitted after a coherence-check cut of the record")
    await env.done(old)
    await env.done(new)
    env.samples_on = False
