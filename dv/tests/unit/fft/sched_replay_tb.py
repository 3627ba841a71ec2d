"""cocotb tests of replay frames in hm_fft_sched, driven at its own ports."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge

from sched_shift_tb import BURST, CLOCK_NS, CUT, REQ, TIME_MOD, check_burst, check_time_rule, lanes_of, lead, slot, watched
from hm_struct import DESC, KIND_CES1, KIND_CES2, KIND_DATA, pack_slots  # noqa: E402  (path set by sched_shift_tb)

REPLAY_ID = 9


def transform_delay(log2, lanes):
    """Clocks from a frame's first beat to its first bin (FFT section, Timing)."""
    return ((1 << log2) - 1) * lanes + log2 + 6 * ((log2 - 1) // 2) + 3


def replay_offer(burst_id, m, log2=7, mask=0b0011, symbols=30, first=0, freq=0x2345678):
    """The request that hm_replay offers for frame m of a stored burst."""
    kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
    desc = dict(replay=1, burst_id=burst_id, slot=1, kind=kind, symbol=max(0, m - 2),
                last_symbol=int(m == symbols + 1), emit=1, ant_frame=mask, ant_use=mask, first_time=first, freq=freq)
    return dict(replay=1, first_sample=first, prefix_skipped=12 if m == 0 else 16, fft_log2=log2,
                ant_mask=mask, desc=desc)


def pack_request(request):
    return REQ.pack(**{**request, "desc": DESC.pack(**request["desc"])})


class SourceBench:
    """Input ring, replay store, hm_chest and hm_eq around the scheduler.

    Both sources take a request only when idle or on the last read of their
    frame, as in hm_top. A frame leaves the transform after its reads and
    the transform delay, and its credit comes back N + 150 clocks later
    with the frame's context. The replay store offers its next frame three
    clocks after a take. Held credits queue in return order and leave one
    per clock as `release` allows.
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
        self.hold_replay = False
        self.held = []
        self.release = 0
        self.credit_log = []
        self.auto_chest = True
        self.banks = [dict(valid=0, ready=0, burst=0, replay=0, ready_at=None) for _ in range(2)]
        self.frame_done = []
        self.ces1_done = []
        self.entries = {}
        self.release_contexts = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        for name in ("burst_valid_i", "cut_valid_i", "credit_i", "credit_replay_i", "shift_valid_i", "frame_done_i",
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
                self.events.append(("credit", self.cycle + (1 << request["fft_log2"]) + 150, request["replay"]))
            due = [e for e in self.events if e[1] <= self.cycle]
            credit = None
            if due:
                self.events.remove(due[0])
                kind, _, context = due[0]
                if kind == "credit" and (self.hold_credits or (self.hold_replay and context)):
                    self.held.append(context)
                else:
                    credit = context
            elif self.held and self.release:
                credit = self.held.pop(0)
                self.release -= 1
            elif any(c in self.held for c in self.release_contexts[:1]):
                credit = self.release_contexts.pop(0)
                self.held.remove(credit)
            dut.credit_i.value = int(credit is not None)
            dut.credit_replay_i.value = int(bool(credit))
            if credit is not None:
                self.credit_log.append((self.cycle, credit))
            if self.auto_chest:
                self._drive_chest()

            # Descriptor beside the first beat into the transform, and the last beat
            first, last = self.entries.pop(self.cycle, (None, False))
            dut.desc_valid_i.value = int(first is not None)
            if first is not None:
                dut.desc_i.value = DESC.pack(**first)
            dut.rot_valid_i.value = int(last)
            dut.rot_last_i.value = int(last)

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
        self.entries[self.cycle + 3] = (request["desc"], beats == 1)
        if beats > 1:
            self.entries[self.cycle + 2 + beats] = (None, True)
        self.frame_done.append((done, request))
        if request["desc"]["kind"] == KIND_CES1:
            self.ces1_done.append(done)
        self.requests.append(request)

    def held_by(self, context):
        """Credits that frames of one context hold: taken and not yet returned."""
        taken = sum(1 for r in self.requests if r["replay"] == context)
        returned = sum(1 for _, c in self.credit_log if c == context)
        return taken - returned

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
    """Replay frames hold at most two credits: two frames without returns, then one per returned credit."""
    bench = SourceBench(dut)
    await bench.start()
    bench.hold_credits = True
    bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 9)]
    await bench.clocks(6000)
    assert len(bench.replays()) == 2, f"{len(bench.replays())} replay frames with four credits free"
    dut._log.info("two replay frames, then a stop with two credits still free")
    for count in (3, 4):
        bench.release += 1
        await bench.wait_for(lambda: len(bench.replays()) == count, 3000, f"replay frame {count}")
        await bench.clocks(3000)
        assert len(bench.replays()) == count, f"{len(bench.replays())} replay frames after {count - 2} returns"
    dut._log.info("one replay frame per returned replay credit")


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
    await bench.wait_for(lambda: len(bench.requests) == 2, 3000, "two replay frames")
    await bench.clocks(3000)
    assert len(bench.requests) == 2
    for late in (0, 1, 2):
        # Return one credit near a replay cut in cycle x, and withdraw the offer from x + 2
        count = len(bench.requests)
        cut_cycle = bench.cycle + 50
        bench.withdraw_at = cut_cycle + 2
        bench.events.append(("force", cut_cycle + late - 1, 1))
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


def full_load_geometry():
    """Heaviest live load that can meet a replay at N = 128, CP = 8 in this build."""
    small = os.environ.get("HM_SMALL") == "1"
    return (0b0011, 4) if small else (0b1111, 8)


def backlog_flags(bench, live, cfg):
    """Clocks by which each live request came after its time rule held."""
    size = 1 << cfg["fft_log2"]
    late = []
    for request in live:
        threshold = size - 1 - lead(size, cfg["sample_period"], lanes_of(request["ant_mask"]))
        target = (request["first_sample"] + threshold - bench.time_base) % TIME_MOD
        late.append(request["cycle"] - target * bench.period)
    return late


@watched(200_000)
async def replay_credit_split(dut):
    """Live frames keep three credits while replay frames hold two, and a returned replay credit never goes to live frames."""
    cfg = slot(7, 16, 10, mask=0b0011)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.hold_credits = True
    bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 12)]
    await bench.wait_for(lambda: len(bench.replays()) == 2, 3000, "two replay frames")
    await bench.clocks(2000)
    assert len(bench.replays()) == 2, f"{len(bench.replays())} replay frames"
    dut._log.info("replay frames hold two credits and stop with three free")

    # A live burst takes its own three
    bench.offer_from = 10 ** 9
    start = (bench.cycle // 4) - 3 * 144
    await bench.admit(3, 0, start)
    await bench.wait_for(lambda: len(bench.lives()) == 3, 6000, "live CES1, CES2 and data frame 0")
    await bench.clocks(3000)
    assert len(bench.lives()) == 3 and len(bench.replays()) == 2, (len(bench.lives()), len(bench.replays()))
    dut._log.info("live frames took the three credits that they always have")

    # Return one credit of each context while the live burst is late
    bench.release_contexts = [0]
    await bench.wait_for(lambda: len(bench.lives()) == 4, 3000, "live frame 4")
    bench.offer_from = 0
    bench.release_contexts = [1]
    await bench.clocks(3000)
    assert len(bench.lives()) == 4 and len(bench.replays()) == 2, (len(bench.lives()), len(bench.replays()))
    assert bench.held_by(0) == 3 and bench.held_by(1) == 1, (bench.held_by(0), bench.held_by(1))
    dut._log.info("the returned replay credit stayed free, and the late live burst kept the FFT slots")

    # Let the live burst finish, then hold three live credits with a short burst
    bench.hold_credits = False
    bench.events.extend(("credit", bench.cycle + 10 + k, c) for k, c in enumerate(bench.held))
    bench.held.clear()
    bench.offers = []
    await bench.wait_for(lambda: len(bench.lives()) == 12, 40_000, "the rest of the live burst")
    await bench.clocks(3000)
    assert bench.held_by(0) == 0 and bench.held_by(1) == 0, (bench.held_by(0), bench.held_by(1))

    short = slot(7, 16, 1, mask=0b0011)
    dut.cfg_slots_i.value = pack_slots([cfg, short, cfg, cfg])
    bench.hold_credits = True
    start = (bench.cycle // 4) - 3 * 144
    await bench.admit(4, 1, start)
    await bench.wait_for(lambda: bench.held_by(0) == 3, 6000, "three live frames")
    assert len(bench.lives()) == 15
    bench.offers = [replay_offer(REPLAY_ID + 1, m, first=144 * m) for m in range(3, 9)]
    bench.offer_from = bench.cycle + 10
    await bench.wait_for(lambda: bench.held_by(1) == 2, 3000, "two replay frames beside three live ones")
    await bench.clocks(3000)
    assert bench.held_by(1) == 2, f"replay frames hold {bench.held_by(1)} credits"
    dut._log.info("with live frames on three credits the replay took its own two and never a third")


@watched(200_000)
async def replay_last_credit_ces1(dut):
    """A live burst admitted while replay frames hold two credits runs on the two it always has."""
    cfg = slot(7, 16, 20, mask=0b0011)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])

    # On time: the replay keeps its two credits for the whole burst
    bench.hold_replay = True
    bench.offers = [replay_offer(REPLAY_ID, m, first=144 * m) for m in range(3, 6)]
    await bench.wait_for(lambda: bench.held_by(1) == 2, 3000, "two replay frames")
    # A second burst starts right after the first one's last sample, so the
    # first burst's last two frames still hold credits when it is admitted
    start = bench.cycle // 4 + 10
    following = start + 2 * 128 + 22 * 144
    await bench.admit(3, 0, start)
    await bench.admit(5, 0, following)
    await bench.wait_for(lambda: len(bench.lives()) == 44, 60_000, "two live bursts")
    latest = 0
    for burst_id, burst_start in ((3, start), (5, following)):
        live = check_burst(dut._log, bench.lives(), burst_id, burst_start, cfg, {})
        latest = max(latest, check_time_rule(dut._log, bench, [r for r in live if r is not live[2]], cfg))
    assert latest <= 8, f"a live frame started {latest} clocks after its time rule held"
    assert len(bench.replays()) == 2
    dut._log.info("on time, two bursts back to back: replay held two credits, every live frame within %d clocks "
                  "of its time rule", latest)

    # Late: replay frames take two credits just before a CES1 that is already due
    bench.hold_replay = False
    bench.events.extend(("credit", bench.cycle + 10 + k, c) for k, c in enumerate(bench.held))
    bench.held.clear()
    bench.offers = []
    await bench.clocks(3000)
    bench.offers = [replay_offer(REPLAY_ID + 1, m, first=144 * m) for m in range(3, 9)]
    bench.offer_from = bench.cycle
    await bench.wait_for(lambda: bench.held_by(1) == 2, 3000, "two replay frames")
    start = bench.cycle // 4 - 4 * 144
    await bench.admit(4, 0, start)
    count = len(bench.requests)
    await bench.wait_for(lambda: len([r for r in bench.lives() if r["desc"]["burst_id"] == 4]) == 22, 60_000,
                         "late live burst")
    live = check_burst(dut._log, bench.lives(), 4, start, cfg, {})
    late = backlog_flags(bench, live, cfg)
    caught = next(k for k, value in enumerate(late) if k > 2 and value <= 8)
    during = [r for r in bench.requests[count:] if r["replay"] and live[0]["cycle"] < r["cycle"] < live[caught]["cycle"]]
    assert not during, f"replay frames at {[r['cycle'] for r in during]} while the live burst was late"
    # Replay credits in hand whenever a data frame from symbol 2 on was requested late
    for request, value in zip(live[4:caught + 1], late[4:caught + 1]):
        held = sum(1 for r in bench.requests if r["replay"] and r["cycle"] < request["cycle"]) - \
            sum(1 for c, ctx in bench.credit_log if ctx and c < request["cycle"])
        assert held == 0, f"data frame {request['desc']['symbol']} requested {value} clocks late with {held} replay credits out"
    dut._log.info("late: backlog of %d clocks cleared by live frame %d, no replay frame inside it, "
                  "replay credits back before data frame 2", late[0], caught)


@watched(300_000)
async def replay_live_full_load(dut):
    """Live burst at N = 128, CP = 8 and the heaviest legal load, replay frames in every free slot."""
    mask, period = full_load_geometry()
    symbols = 40
    cfg = slot(7, 8, symbols, period=period, mask=mask)
    bench = SourceBench(dut, period=period)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    start = 2000 // period + 600
    await bench.admit(3, 0, start)
    bench.offers = [replay_offer(REPLAY_ID, m, mask=mask, symbols=60, first=136 * m) for m in range(62)]
    bench.offer_from = bench.cycle + 20
    dut._log.info("live N = 128, CP = 8, %d antennas, R = %d, with a 60-symbol replay offered", lanes_of(mask), period)
    await bench.wait_for(lambda: len(bench.lives()) == symbols + 2, 200_000, "live frames")
    live = check_burst(dut._log, bench.lives(), 3, start, cfg, {})
    latest = check_time_rule(dut._log, bench, [r for r in live if r is not live[2]], cfg)
    assert latest <= 8, f"a live frame started {latest} clocks after its time rule held"
    gaps = 0
    pairs = list(zip(live[3:], live[4:]))
    for before, after in pairs:
        inside = [r for r in bench.replays() if before["cycle"] < r["cycle"] < after["cycle"]]
        gaps += int(len(inside) == 1)
        assert len(inside) <= 1, f"{len(inside)} replay frames in one symbol period"
    dut._log.info("every live frame within %d clocks of its time rule, a replay frame in %d of %d symbol periods",
                  latest, gaps, len(pairs))
    assert gaps == len(pairs), f"replay frames in only {gaps} of {len(pairs)} symbol periods"


@watched(300_000)
async def replay_chest_early(dut):
    """An antenna dropped after CES2 and a replay frame before the first data frame: the data frame keeps CES2's lanes
    and its first bin trails the ready bank."""
    cfg = slot(7, 16, 1, period=8, mask=0b0011)
    bench = SourceBench(dut, period=8)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    size = 1 << cfg["fft_log2"]
    threshold = size - 1 - lead(size, cfg["sample_period"], 2)
    meaningful = 0
    for step, late in enumerate(range(150, 200, 3)):
        # CES1 is late by `late` vectors, so the first data frame's time rule falls near the bank's ready time
        ces1_due = bench.cycle // 8
        start = ces1_due - 2 * size - cfg["cp_len"] + 4 - threshold - late
        burst_id = 20 + step
        count = len(bench.lives())
        await bench.admit(burst_id, 0, start)
        await bench.wait_for(lambda: len(bench.lives()) == count + 2, 20_000, "live CES2")
        dut.ant_dropped_i.value = 0b0010
        bench.offers = [replay_offer(REPLAY_ID, 3, mask=0b0011)]
        bench.offer_from = bench.cycle
        await bench.wait_for(lambda: len(bench.lives()) == count + 3, 20_000, "first data frame")
        bench.offers = []
        dut.ant_dropped_i.value = 0
        ces2, data = bench.lives()[count + 1], bench.lives()[count + 2]
        assert data["ant_mask"] == 0b0011 and data["desc"]["ant_frame"] == 0b0011
        assert data["desc"]["ant_use"] == 0b0001, f"data frame combines {data['desc']['ant_use']:#06b}"
        first_bin = data["cycle"] + 3 + transform_delay(cfg["fft_log2"], 2)
        due = ((data["first_sample"] + threshold - bench.time_base) % TIME_MOD) * bench.period
        ready_at = ces2["done"] + size + 107
        between = [r for r in bench.replays() if ces2["cycle"] < r["cycle"] < data["cycle"]]
        dut._log.info("late %d: CES1 %d CES2 %d replay %s due %d ready %d data %d", late, bench.lives()[count]["cycle"],
                      ces2["cycle"], [r["cycle"] for r in between], due, ready_at, data["cycle"])
        if between and due < ready_at:
            meaningful += 1
            dut._log.info("late %d: replay frame at %d, data frame due at %d, bank ready at %d, data frame at %d",
                          late, between[0]["cycle"], due, ready_at, data["cycle"])
            assert first_bin >= ready_at, f"first data frame's first bin {ready_at - first_bin} clocks before its bank was ready"
        await bench.clocks(3000)
    assert meaningful, "no case put a replay frame before a first data frame that was due before its bank"
    dut._log.info("%d first data frames after a drop kept CES2's lanes and met their bank behind a replay frame", meaningful)


@watched(200_000)
async def replay_two_per_period(dut):
    """One-antenna live burst at N = 128, CP = 8: two replay frames can share a symbol period, no live frame waits."""
    cfg = slot(7, 8, 30, mask=0b0001)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    start = 2000 // 4 + 600
    await bench.admit(3, 0, start)
    bench.offers = [replay_offer(REPLAY_ID, m, mask=0b0001, symbols=100, first=136 * m) for m in range(102)]
    bench.offer_from = bench.cycle + 20
    await bench.wait_for(lambda: len(bench.lives()) == 32, 100_000, "live frames")
    live = check_burst(dut._log, bench.lives(), 3, start, cfg, {})
    latest = check_time_rule(dut._log, bench, [r for r in live if r is not live[2]], cfg)
    assert latest <= 8, f"a live frame started {latest} clocks after its time rule held"
    counts = [len([r for r in bench.replays() if a["cycle"] < r["cycle"] < b["cycle"]]) for a, b in zip(live[3:], live[4:])]
    dut._log.info("replay frames per symbol period %s, every live frame within %d clocks of its time rule", counts, latest)
    assert max(counts) == 2 and min(counts) >= 1, f"replay frames per period {counts}"


@watched(200_000)
async def replay_live_drop(dut):
    """Live antenna dropped while a two-antenna replay runs: the live frames keep both lanes, so CES1 follows the replay
    frame without waiting for it to leave the transform, and no data frame waits for a credit."""
    cfg = slot(7, 8, 20, mask=0b0011)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    dut.ant_dropped_i.value = 0b0010
    bench.offers = [replay_offer(REPLAY_ID, m, mask=0b0011, first=136 * m) for m in range(3, 40)]
    await bench.wait_for(lambda: bench.held_by(1) == 2, 3000, "two replay frames")
    await bench.clocks(100)
    size = 1 << cfg["fft_log2"]
    threshold = size - 1 - lead(size, cfg["sample_period"], 2)
    start = bench.cycle // 4 - 2 * size - cfg["cp_len"] + 4 - threshold
    admitted = bench.cycle
    await bench.admit(3, 0, start)
    await bench.wait_for(lambda: len(bench.lives()) == 22, 60_000, "live burst")
    live = check_burst(dut._log, bench.lives(), 3, start, cfg, {})
    assert all(r["ant_mask"] == 0b0011 and r["desc"]["ant_frame"] == 0b0011 for r in live)
    assert all(r["desc"]["ant_use"] == 0b0001 for r in live), "a live frame combines the dropped antenna"
    before = [r for r in bench.replays() if r["cycle"] < live[0]["cycle"]]
    last = max(before, key=lambda r: r["cycle"])
    wait = live[0]["cycle"] - admitted
    bound = last["beats"] + 3 + 40
    dut._log.info("CES1 %d clocks after admission, the last replay frame left the transform at %d, CES1 at %d",
                  wait, last["done"], live[0]["cycle"])
    assert live[0]["cycle"] < last["done"], "CES1 waited for a replay frame of the same lanes to leave the transform"
    assert wait <= bound, f"CES1 waited {wait} clocks, bound {bound}"
    for request in live[4:]:
        held = sum(1 for r in bench.requests if r["replay"] and r["cycle"] < request["cycle"]) - \
            sum(1 for c, ctx in bench.credit_log if ctx and c < request["cycle"])
        late = backlog_flags(bench, [request], cfg)[0]
        assert held == 0 or late <= 8, f"data frame {request['desc']['symbol']} {late} clocks late with {held} replay credits out"
    dut._log.info("no live data frame from symbol 2 on was late while a replay frame held a credit")


@watched(400_000)
async def replay_live_2048(dut):
    """N = 2048, CP = 128, two antennas, R = 4 with replay frames in its slots (large build)."""
    if os.environ.get("HM_SMALL") == "1":
        dut._log.info("the small build has no 2048-point frames, nothing to run")
        return
    symbols = 8
    cfg = slot(11, 128, symbols, mask=0b0011)
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    start = 2000 // 4 + 2000
    await bench.admit(3, 0, start)
    bench.offers = [replay_offer(REPLAY_ID, m, log2=11, mask=0b0011, symbols=20, first=2176 * m) for m in range(22)]
    bench.offer_from = bench.cycle + 20
    await bench.wait_for(lambda: len(bench.lives()) == symbols + 2, 300_000, "live frames")
    live = check_burst(dut._log, bench.lives(), 3, start, cfg, {})
    latest = check_time_rule(dut._log, bench, [r for r in live if r is not live[2]], cfg)
    assert latest <= 8, f"a live frame started {latest} clocks after its time rule held"
    counts = [len([r for r in bench.replays() if a["cycle"] < r["cycle"] < b["cycle"]]) for a, b in zip(live[3:], live[4:])]
    dut._log.info("replay frames per symbol period %s, every live frame within %d clocks of its time rule", counts, latest)
    assert counts == [1] * len(counts), f"replay frames per period {counts}"
