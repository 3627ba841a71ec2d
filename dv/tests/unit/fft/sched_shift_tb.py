"""cocotb tests of the window shift in hm_fft_sched, driven at its own ports."""

import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "nco"))

from hm_struct import CFG, DESC, KIND_CES1, KIND_CES2, KIND_DATA, Struct, pack_slots  # noqa: E402

CLOCK_NS = 10
WINDOW_ADVANCE = 4
TIME_MOD = 1 << 24

BURST = Struct(
    ("burst_id", 8, False),
    ("slot", 2, False),
    ("start", 24, False),
    ("freq", 32, True),
    ("emit", 1, False),
    ("fallback", 1, False),
)
CUT = Struct(("replay", 1, False), ("burst_id", 8, False), ("last_valid", 10, False), ("none_valid", 1, False))
SHIFT = Struct(("replay", 1, False), ("burst_id", 8, False), ("symbol", 10, False), ("later", 1, False))
REQ = Struct(
    ("replay", 1, False),
    ("first_sample", 24, False),
    ("prefix_skipped", 10, False),
    ("fft_log2", 4, False),
    ("ant_mask", 4, False),
    ("desc", DESC.width, False),
)


def watched(cycles):
    """Register a test that fails after `cycles` clocks instead of hanging."""
    return cocotb.test(timeout_time=cycles * CLOCK_NS, timeout_unit="ns")


def slot(log2, cp, symbols, period=4, mask=0b1111):
    return dict(fft_log2=log2, cp_len=cp, sample_period=period, ant_mask=mask, num_symbols=symbols)


def lanes_of(mask):
    return bin(mask).count("1")


def lead(size, period, lanes):
    """Start lead of the time rule: L = floor(n_act floor(256 (N - 1) / R) / 256)."""
    return (lanes * ((256 * (size - 1)) // period)) // 256


class Bench:
    """Input ring clock, credits and frame completions around the scheduler.

    The ring completes one vector every `period` clocks. Every taken request
    returns its credit and its frame completion `frame_clocks` later, so only
    the time rule and the shift orders decide when frames start.
    """

    def __init__(self, dut, period=4, time_base=0, ready_rate=1.0, seed=1):
        self.dut = dut
        self.period = period
        self.time_base = time_base
        self.ready_rate = ready_rate
        self.rng = random.Random(seed)
        self.cycle = 0
        self.requests = []
        self.returns = []
        self.ces1_returns = []
        self.shifts = []
        self.frame_clocks = 600

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        self.quiet()
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._run())

    def quiet(self):
        dut = self.dut
        for name in ("burst_valid_i", "cut_valid_i", "credit_i", "credit_replay_i", "shift_valid_i", "frame_done_i",
                     "rot_valid_i", "rot_last_i", "desc_valid_i", "burst_i", "cut_i", "shift_i",
                     "desc_i", "ant_dropped_i", "chest_bank_valid_i", "chest_bank_ready_i",
                     "chest_bank_burst_i", "chest_bank_replay_i", "replay_offer_valid_i",
                     "replay_offer_i", "ces1_done_i", "now_time_i", "cfg_slots_i"):
            getattr(dut, name).value = 0
        dut.chest_bank_free_i.value = 1
        dut.req_ready_i.value = 1

    def now_time(self, cycle):
        return (self.time_base + cycle // self.period) % TIME_MOD

    def set_chest(self, burst_id):
        """Report a ready channel estimate for the burst in bank 0."""
        self.dut.chest_bank_valid_i.value = 1
        self.dut.chest_bank_ready_i.value = 1
        self.dut.chest_bank_burst_i.value = burst_id

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.now_time_i.value = self.now_time(self.cycle)
            due = [r for r in self.returns if r == self.cycle]
            self.returns = [r for r in self.returns if r != self.cycle]
            dut.credit_i.value = int(bool(due))
            dut.frame_done_i.value = int(bool(due))
            dut.ces1_done_i.value = int(self.cycle in self.ces1_returns)
            if len(due) > 1:
                self.returns.append(self.cycle + 1)
            dut.shift_valid_i.value = 0
            if self.shifts and self.shifts[0][0] <= self.cycle:
                _, order = self.shifts.pop(0)
                dut.shift_valid_i.value = 1
                dut.shift_i.value = SHIFT.pack(**order)
            dut.req_ready_i.value = int(self.rng.random() < self.ready_rate)
            await ReadOnly()
            if int(dut.req_valid_o.value) and int(dut.req_ready_i.value):
                request = REQ.unpack(dut.req_o.value.to_unsigned())
                request["desc"] = DESC.unpack(request["desc"])
                request["cycle"] = self.cycle
                request["now"] = self.now_time(self.cycle)
                self.requests.append(request)
                self.returns.append(self.cycle + self.frame_clocks)
                if request["desc"]["kind"] == KIND_CES1:
                    self.ces1_returns.append(self.cycle + self.frame_clocks)

    def order(self, **fields):
        """Send a shift order at the next free clock."""
        self.shifts.append((self.cycle + 1, dict(fields)))

    async def admit(self, burst_id, slot_index, start):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 1
        dut.burst_i.value = BURST.pack(burst_id=burst_id, slot=slot_index, start=start, freq=0x1234567, emit=1)
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 0

    async def wait_requests(self, count, limit):
        for _ in range(limit):
            if len(self.requests) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"only {len(self.requests)} of {count} requests after {limit} clocks")


def expected_first(start, cfg, m, shifts):
    """First useful sample of frame m with the landed shifts: {symbol: +1 or -1}."""
    size, cp = 1 << cfg["fft_log2"], cfg["cp_len"]
    moved = sum(step for symbol, step in shifts.items() if m >= symbol + 2)
    return (start + 2 * size + m * (size + cp) + cp - WINDOW_ADVANCE + moved) % TIME_MOD


def check_burst(log, requests, burst_id, start, cfg, shifts):
    """Compare every request of one burst with the window and prefix the shifts imply."""
    size, cp = 1 << cfg["fft_log2"], cfg["cp_len"]
    ours = [r for r in requests if r["desc"]["burst_id"] == burst_id]
    assert len(ours) == cfg["num_symbols"] + 2, f"burst {burst_id}: {len(ours)} frames"
    previous = None
    for m, request in enumerate(ours):
        desc = request["desc"]
        kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
        assert desc["kind"] == kind and desc["symbol"] == max(0, m - 2), f"frame {m}: {desc}"
        want = expected_first(start, cfg, m, shifts)
        assert request["first_sample"] == want, f"frame {m}: first_sample {request['first_sample']} vs {want}"
        assert desc["first_time"] == want, f"frame {m}: first_time {desc['first_time']} vs {want}"
        skip = cp - WINDOW_ADVANCE if m == 0 else (want - previous - size) % TIME_MOD
        assert request["prefix_skipped"] == skip, f"frame {m}: prefix_skipped {request['prefix_skipped']} vs {skip}"
        previous = want
    log.info("burst %d: %d frames at the shifted windows, prefixes consistent", burst_id, len(ours))
    return ours


def check_time_rule(log, bench, requests, cfg):
    """No frame is requested before its last sample can arrive in time, and none waits long."""
    size = 1 << cfg["fft_log2"]
    latest = 0
    for request in requests:
        # The lead follows the antennas that the request reads, which the build may limit
        threshold = size - 1 - lead(size, cfg["sample_period"], lanes_of(request["ant_mask"]))
        margin = (request["now"] - request["first_sample"] + (1 << 23)) % TIME_MOD - (1 << 23)
        assert margin >= threshold, f"frame {request['desc']['symbol']} early: margin {margin} < {threshold}"
        # Clock at which the rule first held, from the ring clock
        target = (request["first_sample"] + threshold - bench.time_base) % TIME_MOD
        allowed = target * bench.period
        latest = max(latest, request["cycle"] - allowed)
    log.info("time rule kept on %d frames, latest start %d clocks after the rule held", len(requests), latest)
    return latest


async def run_shifted_burst(dut, cfg, orders, burst_id=3, start=2000, ready_rate=1.0):
    """One burst with shift orders sent when the request three symbols earlier is taken."""
    bench = Bench(dut, ready_rate=ready_rate)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.set_chest(burst_id)
    await bench.admit(burst_id, 1, start)
    frames = cfg["num_symbols"] + 2
    pending = sorted(orders, key=lambda item: item[0])
    while len(bench.requests) < frames:
        await RisingEdge(dut.clk_i)
        while pending and len(bench.requests) >= pending[0][0]:
            _, order = pending.pop(0)
            bench.order(**order)
    return bench


@watched(400_000)
async def shift_later_and_earlier(dut):
    """Orders one sample later and earlier land on their data frame and every later one."""
    cfg = slot(7, 16, 40)
    shifts = {5: +1, 12: -1, 20: +1, 21: +1}
    # Most orders go out as the request of symbol d = symbol - 3 is taken, the one for symbol 12
    # only after the frame before its own, and 20 and 21 wait together
    orders = [(5 - 3 + 2 + 1, dict(burst_id=3, symbol=5, later=1)),
              (12 + 2, dict(burst_id=3, symbol=12, later=0)),
              (17 - 3 + 2 + 1, dict(burst_id=3, symbol=20, later=1)),
              (17 - 3 + 2 + 1, dict(burst_id=3, symbol=21, later=1)),
              (30, dict(burst_id=4, symbol=35, later=1)),
              (30, dict(burst_id=3, symbol=36, later=0, replay=1)),
              (31, dict(burst_id=3, symbol=1, later=1)),
              (36, dict(burst_id=3, symbol=45, later=1))]
    dut._log.info("N = 128, CP = 16, 40 symbols, %d orders", len(orders))
    bench = await run_shifted_burst(dut, cfg, orders)
    ours = check_burst(dut._log, bench.requests, 3, 2000, cfg, shifts)
    latest = check_time_rule(dut._log, bench, ours, cfg)
    assert latest <= 8, f"a frame started {latest} clocks after its time rule held"


@watched(600_000)
async def shift_under_backpressure(dut):
    """Orders land right while the source takes a request in only one clock of five."""
    cfg = slot(8, 32, 30)
    shifts = {4: -1, 6: -1, 15: +1, 27: +1}
    orders = [(3, dict(burst_id=7, symbol=4, later=0)),
              (5, dict(burst_id=7, symbol=6, later=0)),
              (10, dict(burst_id=7, symbol=15, later=1)),
              (26, dict(burst_id=7, symbol=27, later=1))]
    dut._log.info("N = 256, CP = 32, requests taken with probability 0.2")
    bench = await run_shifted_burst(dut, cfg, orders, burst_id=7, start=500, ready_rate=0.2)
    ours = check_burst(dut._log, bench.requests, 7, 500, cfg, shifts)
    check_time_rule(dut._log, bench, ours, cfg)


@watched(600_000)
async def shift_dropped_with_burst(dut):
    """An order past the last symbol dies with its burst and never moves the next one."""
    first = slot(7, 8, 10)
    second = slot(7, 8, 50)
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([first, second, first, first])
    bench.set_chest(1)
    await bench.admit(1, 0, 1000)
    while len(bench.requests) < 6:
        await RisingEdge(dut.clk_i)
    dut._log.info("order for symbol 45 of a 10-symbol burst")
    bench.order(burst_id=1, symbol=45, later=1)
    await bench.wait_requests(12, 100_000)
    gap_start = (1000 + 2 * 128 + 12 * (128 + 8) + 50) % TIME_MOD
    bench.set_chest(2)
    await bench.admit(2, 1, gap_start)
    await bench.wait_requests(12 + 52, 300_000)
    check_burst(dut._log, bench.requests, 1, 1000, first, {})
    ours = check_burst(dut._log, bench.requests, 2, gap_start, second, {})
    check_time_rule(dut._log, bench, ours, second)


@watched(400_000)
async def shift_reset_mid_burst(dut):
    """Reset with an order pending: the same burst id, admitted in the first clock after the
    release, reads unmoved windows."""
    cfg = slot(7, 16, 20)
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.set_chest(5)
    await bench.admit(5, 2, 3000)
    while len(bench.requests) < 5:
        await RisingEdge(dut.clk_i)
    bench.order(burst_id=5, symbol=9, later=1)
    for _ in range(20):
        await RisingEdge(dut.clk_i)
    dut._log.info("reset with an order for symbol 9 pending")
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert not int(dut.req_valid_o.value), "request raised in reset"
    # Admit the same burst id in the first clock after the release
    bench.requests = []
    bench.returns = []
    bench.ces1_returns = []
    restart = bench.now_time(bench.cycle) + 50
    dut.rst_ni.value = 1
    dut.burst_valid_i.value = 1
    dut.burst_i.value = BURST.pack(burst_id=5, slot=2, start=restart, freq=0x1234567, emit=1)
    await FallingEdge(dut.clk_i)
    dut.burst_valid_i.value = 0
    await bench.wait_requests(22, 300_000)
    ours = check_burst(dut._log, bench.requests, 5, restart, cfg, {})
    check_time_rule(dut._log, bench, ours, cfg)


@watched(600_000)
async def shift_near_decision(dut):
    """Orders that arrive in the clocks around their frame's start decision still move it."""
    cfg = slot(7, 16, 30)
    start = 2000
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.set_chest(6)
    await bench.admit(6, 0, start)
    size = 1 << cfg["fft_log2"]
    threshold = size - 1 - lead(size, cfg["sample_period"], lanes_of(cfg["ant_mask"]))
    shifts = {}
    plan = []
    for index, offset in enumerate(range(-6, 2)):
        symbol = 3 + 3 * index
        later = index % 2 == 0
        shifts[symbol] = +1 if later else -1
        # Send the order this many clocks from the one in which the unmoved frame may start
        unmoved = expected_first(start, cfg, symbol + 2, {k: v for k, v in shifts.items() if k != symbol})
        plan.append(((unmoved + threshold) * bench.period + offset, dict(burst_id=6, symbol=symbol, later=int(later))))
    dut._log.info("orders from 6 clocks before to 1 clock after the start decision of their frames")
    bench.shifts = sorted(plan, key=lambda item: item[0])
    await bench.wait_requests(cfg["num_symbols"] + 2, 300_000)
    ours = check_burst(dut._log, bench.requests, 6, start, cfg, shifts)
    check_time_rule(dut._log, bench, ours, cfg)
