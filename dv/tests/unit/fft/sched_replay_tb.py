"""cocotb tests of replay frames in hm_fft_sched, driven at its own ports."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sched_shift_tb import BURST, CLOCK_NS, CUT, REQ, TIME_MOD, check_burst, check_time_rule, slot, watched
from hm_struct import DESC, KIND_CES1, KIND_CES2, KIND_DATA, pack_slots  # noqa: E402  (path set by sched_shift_tb)

REPLAY_ID = 9


def transform_delay(log2, lanes):
    """Clocks from a frame's first beat to its first bin (FFT section, Timing)."""
    return ((1 << log2) - 1) * lanes + log2 + 6 * ((log2 - 1) // 2) + 3


def replay_offer(burst_id, m, log2=7, mask=0b0011, symbols=30, first=0, freq=0x2345678):
    """The request that hm_replay offers for frame m of a stored burst."""
    kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
    desc = dict(replay=1, burst_id=burst_id, slot=1, kind=kind, symbol=max(0, m - 2),
                last_symbol=int(m == symbols + 1), emit=1, ant_use=mask, first_time=first, freq=freq)
    return dict(replay=1, first_sample=first, prefix_skipped=12 if m == 0 else 16, fft_log2=log2,
                ant_mask=mask, desc=desc)


def pack_request(request):
    return REQ.pack(**{**request, "desc": DESC.pack(**request["desc"])})


class SourceBench:
    """Input ring, replay store, hm_chest and hm_eq around the scheduler.

    Both sources take a request only when idle or on the last read of their
    frame, as in hm_top. A frame leaves the transform after its reads and
    the transform delay, and its credit comes back N + 150 clocks later.
    The replay store offers its next frame three clocks after a take.
    """

    def __init__(self, dut, period=4, seed=1):
        self.dut = dut
        self.period = period
        self.rng = random.Random(seed)
        self.cycle = 0
        self.busy_until = 0
        self.requests = []
        self.events = []
        self.offers = []
        self.offer_from = 0
        self.withdraw_at = None
        self.cut_at = None
        self.cut_fields = {}
        self.time_base = 0
        self.hold_credits = False
        self.held_credits = 0
        self.release = 0
        self.auto_chest = True
        self.banks = [dict(valid=0, ready=0, burst=0, replay=0, ready_at=None) for _ in range(2)]
        self.frame_done = []
        self.ces1_done = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("burst_valid_i", "cut_valid_i", "credit_i", "shift_valid_i", "frame_done_i",
                     "ces1_done_i", "rot_valid_i", "rot_last_i", "desc_valid_i", "burst_i", "cut_i",
                     "shift_i", "desc_i", "ant_dropped_i", "chest_bank_valid_i", "chest_bank_ready_i",
                     "chest_bank_burst_i", "chest_bank_replay_i", "replay_offer_valid_i",
                     "replay_offer_i", "now_time_i", "cfg_slots_i"):
            getattr(dut, name).value = 0
        dut.chest_bank_free_i.value = 1
        dut.req_ready_i.value = 1
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(4):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self._run())

    def now_time(self, cycle):
        return (cycle // self.period) % TIME_MOD

    def offer_valid(self):
        if not self.offers or self.cycle < self.offer_from:
            return False
        return self.withdraw_at is None or self.cycle < self.withdraw_at

    def _chest(self, request, done):
        """Bank life as hm_chest keeps it: taken by CES1, ready N + 107 clocks after CES2, freed by the last frame."""
        desc = request["desc"]
        size = 1 << request["fft_log2"]
        if desc["kind"] == KIND_CES1:
            free = [b for b in self.banks if not b["valid"]]
            assert free, f"CES1 of burst {desc['burst_id']} found no free bank"
            free[0].update(valid=1, ready=0, burst=desc["burst_id"], replay=desc["replay"], ready_at=None)
            return
        for bank in self.banks:
            if bank["valid"] and bank["burst"] == desc["burst_id"] and bank["replay"] == desc["replay"]:
                if desc["kind"] == KIND_CES2:
                    bank["ready_at"] = done + size + 107
                elif desc["last_symbol"]:
                    bank.update(valid=0, ready=0, ready_at=None)

    def _drive_chest(self):
        dut = self.dut
        for bank in self.banks:
            if bank["ready_at"] is not None and self.cycle >= bank["ready_at"]:
                bank["ready"] = 1
        dut.chest_bank_valid_i.value = sum(b["valid"] << i for i, b in enumerate(self.banks))
        dut.chest_bank_ready_i.value = sum(b["ready"] << i for i, b in enumerate(self.banks))
        dut.chest_bank_replay_i.value = sum(b["replay"] << i for i, b in enumerate(self.banks))
        dut.chest_bank_burst_i.value = sum(b["burst"] << (8 * i) for i, b in enumerate(self.banks))
        dut.chest_bank_free_i.value = int(not all(b["valid"] for b in self.banks))

    async def _run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.cycle += 1
            dut.now_time_i.value = self.now_time(self.cycle)

            # Finish frames in the transform and return their credits
            finished = [item for item in self.frame_done if item[0] == self.cycle]
            self.frame_done = [item for item in self.frame_done if item[0] != self.cycle]
            dut.frame_done_i.value = int(bool(finished))
            dut.ces1_done_i.value = int(self.cycle in self.ces1_done)
            for _, request in finished:
                if self.auto_chest:
                    self._chest(request, self.cycle)
                self.events.append(("credit", self.cycle + (1 << request["fft_log2"]) + 150))
            due = [e for e in self.events if e[1] <= self.cycle]
            credit = 0
            if due:
                self.events.remove(due[0])
                if self.hold_credits and due[0][0] == "credit":
                    self.held_credits += 1
                else:
                    credit = 1
            elif self.held_credits and self.release:
                self.held_credits -= 1
                self.release -= 1
                credit = 1
            dut.credit_i.value = credit
            if self.auto_chest:
                self._drive_chest()

            # Cut in a chosen clock
            dut.cut_valid_i.value = int(self.cycle == self.cut_at)
            dut.cut_i.value = CUT.pack(**self.cut_fields)

            # Offer the next replay frame
            valid = self.offer_valid()
            dut.replay_offer_valid_i.value = int(valid)
            if valid:
                dut.replay_offer_i.value = pack_request(self.offers[0])
            dut.req_ready_i.value = int(self.cycle >= self.busy_until)

            await ReadOnly()
            if int(dut.req_valid_o.value) and int(dut.req_ready_i.value):
                self._take(REQ.unpack(dut.req_o.value.to_unsigned()))

    def _take(self, request):
        request["desc"] = DESC.unpack(request["desc"])
        request["cycle"] = self.cycle
        request["now"] = self.now_time(self.cycle)
        if request["replay"]:
            assert self.offer_valid() or self.cycle == self.withdraw_at, f"replay request at {self.cycle} with no offer"
            want = self.offers.pop(0)
            assert pack_request(request) == pack_request(want), f"replay request {request} is not the offer {want}"
            self.offer_from = self.cycle + 3
        lanes = bin(request["ant_mask"]).count("1")
        beats = lanes << request["fft_log2"]
        self.busy_until = self.cycle + beats
        done = self.cycle + 3 + beats + transform_delay(request["fft_log2"], lanes)
        request["beats"] = beats
        request["done"] = done
        self.frame_done.append((done, request))
        if request["desc"]["kind"] == KIND_CES1:
            self.ces1_done.append(done)
        self.requests.append(request)

    async def admit(self, burst_id, slot_index, start, emit=1):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 1
        dut.burst_i.value = BURST.pack(burst_id=burst_id, slot=slot_index, start=start, freq=0x1234567, emit=emit)
        await FallingEdge(dut.clk_i)
        dut.burst_valid_i.value = 0

    async def clocks(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk_i)

    async def wait_for(self, predicate, limit, what):
        for _ in range(limit):
            if predicate():
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError(f"{what} not seen within {limit} clocks")

    def replays(self):
        return [r for r in self.requests if r["replay"]]

    def lives(self):
        return [r for r in self.requests if not r["replay"]]


@watched(200_000)
async def replay_free_slots(dut):
    """Replay frames run between just-in-time live frames and never delay one."""
    cfg = slot(7, 16, 40, mask=0b0011)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    start = 2000
    await bench.admit(3, 0, start)
    await bench.wait_for(lambda: bench.requests, 20_000, "live CES1")
    dut._log.info("live burst N = 128, CP = 16, two antennas, R = 4, with 24 replay frames offered")
    bench.offers = [replay_offer(REPLAY_ID, m, symbols=22, first=100 + 144 * m) for m in range(24)]
    bench.offer_from = bench.cycle + 20
    await bench.wait_for(lambda: len(bench.lives()) == 42, 60_000, "live frames")
    live = check_burst(dut._log, bench.lives(), 3, start, cfg, {})
    # The first data frame waits for the channel estimate, the rest start by the time rule
    latest = check_time_rule(dut._log, bench, [r for r in live if r is not live[2]], cfg)
    assert latest <= 8, f"a live frame started {latest} clocks after its time rule held"
    inside = [r for r in bench.replays() if live[0]["cycle"] < r["cycle"] < live[-1]["cycle"]]
    dut._log.info("%d replay frames placed between live frames", len(inside))
    assert len(inside) >= 12, f"only {len(inside)} replay frames used the free slots"
    for replay in inside:
        following = min(r["cycle"] for r in live if r["cycle"] > replay["cycle"])
        assert following >= replay["cycle"] + replay["beats"], f"live frame at {following} inside the replay at {replay['cycle']}"
    await bench.wait_for(lambda: not bench.offers, 40_000, "the rest of the replay")
    kinds = [r["desc"]["kind"] for r in bench.replays()]
    assert kinds[:2] == [KIND_CES1, KIND_CES2] and len(kinds) == 24, f"replay frames {kinds}"
    dut._log.info("all 24 replay frames taken, exact copies of their offers")


@watched(100_000)
async def replay_credit(dut):
    """Every replay frame takes a credit: three frames without returns, then one per credit."""
    bench = SourceBench(dut)
    await bench.start()
    bench.hold_credits = True
    bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 9)]
    await bench.clocks(6000)
    assert len(bench.replays()) == 3, f"{len(bench.replays())} replay frames on three credits"
    dut._log.info("three replay frames on three credits, then a stop")
    for count in (4, 5):
        bench.release += 1
        await bench.wait_for(lambda: len(bench.replays()) == count, 3000, f"replay frame {count}")
        await bench.clocks(3000)
        assert len(bench.replays()) == count, f"{len(bench.replays())} replay frames after {count - 3} returns"
    dut._log.info("one replay frame per returned credit")


@watched(100_000)
async def replay_bank_wait(dut):
    """Replay CES1 needs a free bank and no other replay bank, the first data frame its own ready bank."""
    bench = SourceBench(dut)
    bench.auto_chest = False
    await bench.start()
    bench.offers = [replay_offer(REPLAY_ID, m) for m in range(3)]
    dut.chest_bank_free_i.value = 0
    await bench.clocks(1500)
    assert not bench.requests, "replay CES1 raised with no free bank"
    dut.chest_bank_free_i.value = 1
    dut.chest_bank_valid_i.value = 0b01
    dut.chest_bank_replay_i.value = 0b01
    dut.chest_bank_burst_i.value = REPLAY_ID - 1
    await bench.clocks(1500)
    assert not bench.requests, "replay CES1 raised while an older replay holds a bank"
    dut._log.info("CES1 held without a free bank and while the older replay holds one")
    dut.chest_bank_valid_i.value = 0
    dut.chest_bank_replay_i.value = 0
    await bench.wait_for(lambda: bench.requests, 100, "replay CES1")
    await bench.wait_for(lambda: len(bench.requests) == 2, 1000, "replay CES2")

    # A second stored burst's CES1 waits until the first CES1 has reached hm_chest
    bench.offers = [replay_offer(REPLAY_ID + 1, 0)] + bench.offers
    await bench.wait_for(lambda: len(bench.requests) == 3, 3000, "second CES1")
    ces1_done = bench.requests[0]["done"]
    assert bench.requests[2]["cycle"] > ces1_done, f"CES1 at {bench.requests[2]['cycle']} before the first left at {ces1_done}"
    dut._log.info("second CES1 %d clocks after the first left the transform", bench.requests[2]["cycle"] - ces1_done)

    # First data frame waits for the bank of its burst in the replay context
    dut.chest_bank_valid_i.value = 0b11
    dut.chest_bank_ready_i.value = 0b10
    dut.chest_bank_replay_i.value = 0b01
    dut.chest_bank_burst_i.value = (REPLAY_ID << 8) | REPLAY_ID
    await bench.clocks(1500)
    assert len(bench.requests) == 3, "first data frame raised on the live bank of the same burst id"
    dut.chest_bank_ready_i.value = 0b11
    await bench.wait_for(lambda: len(bench.requests) == 4, 100, "first data frame")
    assert bench.requests[3]["desc"]["kind"] == KIND_DATA and bench.requests[3]["desc"]["symbol"] == 0
    dut._log.info("first data frame raised once its replay bank was ready")


@watched(100_000)
async def replay_geometry(dut):
    """A replay frame of another geometry waits for the frames in flight to leave the transform."""
    bench = SourceBench(dut)
    await bench.start()
    log2 = 7
    wide = 8
    bench.offers = ([replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 5)] +
                    [replay_offer(REPLAY_ID, 5, log2=wide, mask=0b0001)] +
                    [replay_offer(REPLAY_ID, 6, log2=wide, mask=0b0001)])
    await bench.wait_for(lambda: len(bench.requests) == 4, 10_000, "four replay frames")
    first, second, third, fourth = bench.requests
    assert second["cycle"] <= first["cycle"] + first["beats"] + 12, "same geometry frames not back to back"
    assert third["cycle"] > second["done"], f"new geometry at {third['cycle']}, old frame left at {second['done']}"
    assert fourth["cycle"] <= third["cycle"] + third["beats"] + 12, "same geometry frames not back to back"
    dut._log.info("geometry (%d, 2) to (%d, 1): raised %d clocks after the old frame left", log2, wide,
                  third["cycle"] - second["done"])


@watched(100_000)
async def replay_withdrawn_after_cut(dut):
    """An offer withdrawn two clocks after a replay cut is either taken whole and counted, or never raised."""
    bench = SourceBench(dut)
    await bench.start()
    bench.hold_credits = True
    bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 9)]
    await bench.wait_for(lambda: len(bench.requests) == 3, 3000, "three replay frames")
    await bench.clocks(3000)
    assert len(bench.requests) == 3
    for late in (0, 1, 2):
        # Return one credit near a replay cut in cycle x, and withdraw the offer from x + 2
        count = len(bench.requests)
        cut_cycle = bench.cycle + 50
        bench.withdraw_at = cut_cycle + 2
        bench.events.append(("force", cut_cycle + late - 1))
        bench.cut_at = cut_cycle
        bench.cut_fields = dict(replay=1, burst_id=REPLAY_ID, last_valid=3, none_valid=0)
        await bench.clocks(2000)
        taken = len(bench.requests) - count
        dut._log.info("credit in cycle x%+d: %d request from the offer withdrawn in x + 2", late - 1, taken)
        assert taken == (1 if late < 2 else 0), f"{taken} requests from an offer withdrawn in x + 2"
        bench.withdraw_at = None
        bench.offers = [replay_offer(REPLAY_ID + 1, m, first=144 * m) for m in range(3, 9)]
        bench.offer_from = bench.cycle + 10
        await bench.clocks(2000)
        spare = len(bench.requests) - count - taken
        assert spare == 1 - taken, f"{spare} frames of the next burst with {1 - taken} credit left"
        bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 9)]
        bench.offer_from = bench.cycle + 10
    dut._log.info("every frame from a withdrawn offer was counted against the credits")
