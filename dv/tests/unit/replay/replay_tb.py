"""Tests of hm_replay against the replay store model."""

import os
import random
from collections import defaultdict, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from replay_ref import BUILDS, ReplayRef, fits, ones, replay_need
from replay_structs import (ABORT, BEAT, BURST, CUT, DESC, KIND_CES1, KIND_CES2, KIND_DATA,
                            pack_req, pack_slots, unpack_req)

CLOCK_NS = 10
NCO_LATENCY = 11
TAKE_TO_BEAT = 3
TAKE_TO_OFFER = 3
BEAT_TO_OFFER = 9
FINAL_TO_OFFER = 7
# hm_fft reports a frame's final descriptor two clocks after its last beat leaves hm_nco
BEAT_TO_FINAL = NCO_LATENCY + 2

BUILD = "small" if os.environ.get("HM_REPLAY_BUILD") == "small" else "large"
DEPTH = BUILDS[BUILD]["depth"]
ANTENNAS = BUILDS[BUILD]["antennas"]
MAX_LOG2 = BUILDS[BUILD]["fft_max_log2"]
ALL_ANTENNAS = (1 << ANTENNAS) - 1


def default_cfg(**fields):
    cfg = dict(tag=0, fft_log2=7, cp_len=16, sample_period=4, ant_mask=ALL_ANTENNAS, occ_half=52,
               pilot_pairs=4, pilot_bin=0, modulation=1, num_symbols=4, track_period=4,
               block_mode=1, smooth_span=3, acq_window=16, det_threshold=0x4000, det_plateau=32)
    cfg.update(fields)
    return cfg


def antennas_of(mask):
    return [a for a in range(4) if mask >> a & 1]


class Burst:
    """One admitted burst and the live frames that the input ring will send."""

    def __init__(self, rng, burst_id, slot, cfg, start=1000, drops=None, late_drops=None):
        self.burst_id = burst_id
        self.slot = slot
        self.cfg = cfg
        self.start = start
        self.drops = drops or {}
        self.late_drops = late_drops or {}
        self.frames = []
        n = 1 << cfg["fft_log2"]
        cp = cfg["cp_len"]
        frame_mask = cfg["ant_mask"] & ALL_ANTENNAS
        use = frame_mask
        for m in range(cfg["num_symbols"] + 2):
            use &= ~self.drops.get(m, 0)
            kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
            first_time = (start + 2 * n + m * (n + cp) + cp - 4 + rng.choice((0, 0, 0, 1, -1))) % (1 << 24)
            desc = dict(replay=0, burst_id=burst_id, slot=slot, kind=kind, symbol=max(m - 2, 0),
                        last_symbol=int(m == cfg["num_symbols"] + 1), emit=0, aborted=0, fallback=0,
                        ant_frame=frame_mask, ant_use=use, exponent=0, first_time=first_time, freq=0)
            # A drop inside the frame reaches only its final descriptor
            use &= ~self.late_drops.get(m, 0)
            beats = []
            for _ in range(n):
                for antenna in antennas_of(frame_mask):
                    beats.append(dict(first=int(not beats), last=0, antenna=antenna,
                                      re=rng.randint(-2048, 2047), im=rng.randint(-2048, 2047)))
            beats[-1]["last"] = 1
            self.frames.append((desc, beats, rng.randint(-(1 << 31), (1 << 31) - 1), use))


class Bench:
    """Plays hm_ctrl, the input ring, hm_nco and the frame scheduler around hm_replay."""

    def __init__(self, dut, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ReplayRef(BUILD)
        self.cycle = 0
        self.slots = [default_cfg() for _ in range(4)]
        self.timeout = 1 << 20
        self.events = defaultdict(list)
        self.live = deque()
        self.live_frame = None
        self.live_wait = 0
        self.final = defaultdict(list)
        self.request = None
        self.take_delay = (0, 0)
        self.take_wait = None
        self.taking = True
        self.expected = deque()
        self.current = None
        self.frames_done = 0
        self.aborts = []
        self.expected_aborts = deque()
        self.offer_rises = []
        self.last_offer_valid = 0
        self.takes = []
        self.frame_log = []
        self.next_burst_id = 0
        self.in_reset = False
        self.grace_until = 0
        self.ready = 0
        self.offer_valid = 0
        self.store_free = DEPTH
        self.pending = 0
        self.last_live_cycle = 0
        self.last_final_cycle = 0
        self.live_hold = 0
        self.overlap = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        self.idle_inputs()
        self.drive_slots()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1

    def idle_inputs(self):
        dut = self.dut
        for name in ("burst_valid_i", "cut_valid_i", "live_beat_valid_i", "live_desc_valid_i",
                     "final_valid_i", "req_valid_i"):
            getattr(dut, name).value = 0
        for name in ("burst_i", "cut_i", "live_beat_i", "live_desc_i", "final_i", "req_i"):
            getattr(dut, name).value = 0
        dut.replay_timeout_i.value = self.timeout

    def drive_slots(self):
        self.dut.cfg_slots_i.value = pack_slots(self.slots)

    # Stimulus
    def admit(self, cycle, burst, emit=0, fallback=0):
        """Admit `burst` in `cycle`. The live frames follow in ring order."""
        def action():
            self.dut.burst_valid_i.value = 1
            self.dut.burst_i.value = BURST.pack(burst_id=burst.burst_id, slot=burst.slot,
                                                start=burst.start, freq=0, emit=emit,
                                                fallback=fallback)
            self.model.admit(burst.burst_id, burst.slot, burst.cfg, emit)
        self.events[cycle].append(action)
        self.live_hold = max(self.live_hold, cycle + 2)

    def queue_frames(self, burst, gap=(0, 40), frames=None):
        for index, frame in enumerate(burst.frames):
            if frames is not None and index not in frames:
                continue
            self.live.append((self.rng.randint(*gap), frame))

    def cut(self, cycle, burst_id, last_valid=0, none_valid=0, replay=0):
        def action():
            self.dut.cut_valid_i.value = 1
            self.dut.cut_i.value = CUT.pack(replay=replay, burst_id=burst_id, last_valid=last_valid,
                                            none_valid=none_valid)
            self.model.cut(burst_id, last_valid, none_valid, replay)
            self.grace_until = self.cycle + 2
        self.events[cycle].append(action)

    def new_burst(self, cfg, slot=0, **options):
        burst = Burst(self.rng, self.next_burst_id, slot, cfg, **options)
        self.next_burst_id = (self.next_burst_id + 1) % 256
        return burst

    # One clock
    async def step(self):
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        self.sample()
        self.idle_inputs()
        if self.in_reset:
            return
        for action in self.events.pop(self.cycle, []):
            action()
        self.drive_live()
        self.drive_final()
        self.drive_request()
        while self.model.head_finished():
            self.model.release()

    def sample(self):
        dut = self.dut
        offer_valid = int(dut.offer_valid_o.value)
        if self.in_reset or not int(dut.rst_ni.value):
            for name in ("offer_valid_o", "req_ready_o", "beat_valid_o", "desc_valid_o", "abort_valid_o"):
                assert not int(getattr(dut, name).value), f"{name} high in reset"
            self.last_offer_valid = 0
            return
        if offer_valid and not self.last_offer_valid:
            self.offer_rises.append(self.cycle)
        self.last_offer_valid = offer_valid
        if offer_valid:
            offer = unpack_req(dut.offer_o.value.to_unsigned())
            expected = self.model.offer()
            # The offer may still show the old frame up to two clocks after a cut
            if self.cycle > self.grace_until:
                assert expected is not None, f"cycle {self.cycle}: offer while the model has none: {offer}"
                assert offer == expected, f"cycle {self.cycle}: offer {offer} expected {expected}"
        if int(dut.beat_valid_o.value):
            self.overlap += int(dut.live_beat_valid_i.value)
            beat = BEAT.unpack(dut.beat_o.value.to_unsigned())
            if self.current is None:
                assert self.expected, f"cycle {self.cycle}: beat with no frame taken"
                take_cycle, request, beats = self.expected.popleft()
                assert self.cycle == take_cycle + TAKE_TO_BEAT, \
                    f"first beat in cycle {self.cycle}, taken in {take_cycle}"
                assert int(dut.desc_valid_o.value), "no descriptor beside the first beat"
                desc = DESC.unpack(dut.desc_o.value.to_unsigned())
                assert desc == request["desc"], f"descriptor {desc} expected {request['desc']}"
                self.current = (beats, 0, self.cycle)
            else:
                assert not int(dut.desc_valid_o.value), "descriptor beside a later beat"
            beats, index, first_cycle = self.current
            assert self.cycle == first_cycle + index, f"gap inside a replay frame at beat {index}"
            assert beat == beats[index], f"cycle {self.cycle} beat {index}: {beat} expected {beats[index]}"
            index += 1
            self.current = None if index == len(beats) else (beats, index, first_cycle)
            if self.current is None:
                self.frames_done += 1
                self.frame_log.append(first_cycle)
        else:
            assert self.current is None, f"cycle {self.cycle}: replay frame broken off"
            assert not int(dut.desc_valid_o.value), "descriptor without a beat"
        if int(dut.abort_valid_o.value):
            fields = ABORT.unpack(dut.abort_o.value.to_unsigned())
            assert self.expected_aborts, f"cycle {self.cycle}: unexpected abort {fields}"
            cycle = self.expected_aborts.popleft()
            expected = self.model.abort()
            assert fields == expected, f"abort {fields} expected {expected}"
            assert cycle is None or cycle == self.cycle, f"abort in cycle {self.cycle}, expected {cycle}"
            self.aborts.append((self.cycle, fields))
        self.ready = int(dut.req_ready_o.value)
        self.offer_valid = offer_valid
        self.store_free = int(dut.store_free_o.value)
        self.pending = int(dut.replay_pending_o.value)

    def drive_live(self):
        dut = self.dut
        if self.live_frame is None:
            if not self.live or self.cycle < self.live_hold:
                return
            if self.live_wait == 0:
                self.live_wait = self.live[0][0] + 1
            self.live_wait -= 1
            if self.live_wait:
                return
            _, (desc, beats, freq, final_use) = self.live.popleft()
            entry = self.model.live_frame(desc, beats)
            self.live_frame = [desc, beats, 0, entry, dict(desc, freq=freq, ant_use=final_use)]
        desc, beats, index, entry, final = self.live_frame
        dut.live_beat_valid_i.value = 1
        dut.live_beat_i.value = BEAT.pack(**beats[index])
        if index == 0:
            dut.live_desc_valid_i.value = 1
            dut.live_desc_i.value = DESC.pack(**desc)
        index += 1
        if index == len(beats):
            self.final[self.cycle + BEAT_TO_FINAL].append(final)
            self.model.live_last(desc, entry)
            self.last_live_cycle = self.cycle
            self.live_frame = None
        else:
            self.live_frame[2] = index

    def drive_final(self):
        for desc in self.final.pop(self.cycle, []):
            self.dut.final_valid_i.value = 1
            self.dut.final_i.value = DESC.pack(**desc)
            self.model.final_desc(desc)
            self.last_final_cycle = self.cycle

    def drive_request(self):
        dut = self.dut
        if self.request is None and self.taking and self.offer_valid:
            if self.take_wait is None:
                self.take_wait = self.rng.randint(*self.take_delay)
            if self.take_wait == 0:
                self.request = unpack_req(dut.offer_o.value.to_unsigned())
                self.take_wait = None
            else:
                self.take_wait -= 1
        if self.request is None:
            return
        dut.req_valid_i.value = 1
        dut.req_i.value = pack_req(self.request)
        if self.ready:
            request, beats = self.model.take()
            assert request == self.request
            self.expected.append((self.cycle, request, beats))
            self.takes.append(self.cycle)
            self.request = None

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        for _ in range(limit):
            await self.step()
            if condition():
                return
        raise AssertionError(f"cycle {self.cycle}: timed out waiting for {what}")

    async def drain(self, limit=200000):
        """Run until every live frame is in and every replay has left."""
        await self.run_until(lambda: not self.live and self.live_frame is None and not self.final
                             and not self.model.entries and not self.expected and self.current is None
                             and self.request is None and self.store_free == DEPTH and not self.pending,
                             limit, "the store to drain")

    async def reset(self, cycles=3):
        """Pulse rst_ni and forget everything in flight."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        self.cycle += 1
        dut.rst_ni.value = 0
        self.in_reset = True
        self.idle_inputs()
        for _ in range(cycles):
            await self.step()
        self.model.reset()
        self.live.clear()
        self.live_frame = None
        self.final.clear()
        self.events.clear()
        self.request = None
        self.take_wait = None
        self.expected.clear()
        self.current = None
        dut.rst_ni.value = 1
        self.in_reset = False
        await Timer(1, unit="ns")
        assert not int(dut.req_ready_o.value), "req_ready_o high in the first clock after reset"
        assert int(dut.store_free_o.value) == DEPTH and not int(dut.replay_pending_o.value)

    def admit_now(self, burst):
        """Admit `burst` in the current cycle."""
        self.admit(self.cycle, burst)
        for action in self.events.pop(self.cycle):
            action()


def log(dut, text):
    dut._log.info(text)


def exact_fill_cfg():
    """A configuration whose block-mode burst fills the store exactly."""
    n_act = ANTENNAS
    log2 = 7
    symbols = DEPTH // ((1 << log2) * n_act) - 2
    return default_cfg(fft_log2=log2, cp_len=8, ant_mask=ALL_ANTENNAS, num_symbols=symbols)


@cocotb.test()
async def test_exact_fill(dut):
    """A burst that fills the store exactly is stored and replayed, one more sample falls back."""
    bench = Bench(dut, seed=11)
    await bench.start()
    cfg = exact_fill_cfg()
    bench.slots[0] = cfg
    bench.drive_slots()
    await bench.run(2)
    assert bench.store_free == DEPTH, f"store_free_o {bench.store_free} after reset"
    assert replay_need(cfg, ANTENNAS) == DEPTH
    assert fits(cfg, ANTENNAS, bench.store_free)
    log(dut, f"exact fill: S = {cfg['num_symbols']}, {DEPTH} samples")

    burst = bench.new_burst(cfg)
    admit_cycle = bench.cycle + 1
    bench.admit(admit_cycle, burst)
    await bench.run(1)
    await bench.step()
    assert bench.store_free == DEPTH, "store_free_o fell before cycle c + 2"
    await bench.step()
    assert bench.cycle == admit_cycle + 2
    assert bench.store_free == 0, f"store_free_o {bench.store_free} with the store full"
    assert not bench.pending, "replay_pending_o rose before cycle c + 3"
    await bench.step()
    assert bench.pending, "replay_pending_o low in cycle c + 3 with a stored burst"

    # One sample over: a burst that needs more than the free store falls back
    over = default_cfg(fft_log2=7, cp_len=8, ant_mask=1, num_symbols=1)
    assert replay_need(over, ANTENNAS) == bench.store_free + 384
    assert not fits(over, ANTENNAS, bench.store_free)
    assert not fits(over, ANTENNAS, replay_need(over, ANTENNAS) - 1)
    assert fits(over, ANTENNAS, replay_need(over, ANTENNAS))
    bench.slots[1] = over
    bench.drive_slots()
    fallback = bench.new_burst(over, slot=1)
    bench.admit(bench.cycle + 5, fallback, emit=1, fallback=1)

    bench.queue_frames(burst)
    bench.queue_frames(fallback)
    await bench.drain()
    assert bench.frames_done == cfg["num_symbols"] + 2, f"{bench.frames_done} frames replayed"
    log(dut, f"exact fill: {bench.frames_done} frames replayed, fallback burst not stored")


@cocotb.test()
async def test_frames_and_drops(dut):
    """Bursts of every size and antenna set, with an antenna drop, replayed bit for bit."""
    bench = Bench(dut, seed=12)
    await bench.start()
    bench.take_delay = (0, 30)
    sizes = [7, 8, 9] + ([10, 11] if MAX_LOG2 == 11 else [])
    cycle = 5
    bursts = []
    for index, log2 in enumerate(sizes):
        mask = [ALL_ANTENNAS, 1, ALL_ANTENNAS & 0b1010 or 1, ALL_ANTENNAS & 0b0111 or 1][index % 4]
        n_act = ones(mask)
        symbols = min(6, DEPTH // 2 // ((1 << log2) * n_act) - 2)
        if symbols < 1:
            mask, n_act = 1, 1
            symbols = min(6, DEPTH // 2 // (1 << log2) - 2)
        cfg = default_cfg(fft_log2=log2, cp_len=(1 << log2) // 8, ant_mask=mask, num_symbols=symbols)
        drops = {}
        late_drops = {}
        if n_act > 1:
            late_drops = {3: 1 << antennas_of(mask)[-1]}
        if n_act > 2:
            drops = {5: 1 << antennas_of(mask)[0]}
        bursts.append(bench.new_burst(cfg, slot=index % 4, drops=drops, late_drops=late_drops))
    for burst in bursts:
        await bench.run_until(lambda: not bench.model.entries and bench.store_free == DEPTH, 400000,
                              "the previous burst to leave")
        bench.slots[burst.slot] = burst.cfg
        bench.drive_slots()
        assert fits(burst.cfg, ANTENNAS, bench.store_free)
        bench.admit(bench.cycle + 1, burst)
        bench.queue_frames(burst)
        log(dut, f"burst {burst.burst_id}: N = {1 << burst.cfg['fft_log2']}, mask {burst.cfg['ant_mask']:#x}, "
                 f"S = {burst.cfg['num_symbols']}")
    await bench.drain(800000)
    total = sum(len(b.frames) for b in bursts)
    assert bench.frames_done == total, f"{bench.frames_done} of {total} frames replayed"
    log(dut, f"frames and drops: {total} frames replayed")


@cocotb.test()
async def test_back_to_back(dut):
    """Replay frames leave back to back at one beat per clock, with the stated offer timing."""
    bench = Bench(dut, seed=13)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=8)
    bench.slots[0] = cfg
    bench.drive_slots()
    burst = bench.new_burst(cfg)
    bench.admit(3, burst)
    bench.taking = False
    bench.queue_frames(burst, gap=(0, 0))
    await bench.run_until(lambda: bench.offer_rises, 20000, "the first offer")
    ready_cycle = max(bench.last_live_cycle + BEAT_TO_OFFER, bench.last_final_cycle + FINAL_TO_OFFER)
    assert bench.offer_rises[0] == ready_cycle, \
        f"first offer in cycle {bench.offer_rises[0]}, expected {ready_cycle}"
    bench.taking = True
    await bench.drain()
    frames = len(burst.frames)
    assert bench.frames_done == frames
    for previous, take in zip(bench.takes, bench.takes[1:]):
        assert take - previous == 128, f"takes {previous} and {take} are not back to back"
    for previous, first in zip(bench.frame_log, bench.frame_log[1:]):
        assert first - previous == 128, "replay frames have a gap"
    rises = bench.offer_rises
    for take, rise in zip(bench.takes, rises[1:]):
        assert rise == take + TAKE_TO_OFFER, f"offer in cycle {rise} after a take in cycle {take}"
    log(dut, f"back to back: {frames} frames of 128 beats with no gap")


@cocotb.test()
async def test_release_timing(dut):
    """store_free_o rises three clocks after the last read of the last frame."""
    bench = Bench(dut, seed=14)
    await bench.start()
    cfg = default_cfg(fft_log2=8, cp_len=16, ant_mask=ALL_ANTENNAS, num_symbols=2)
    bench.slots[0] = cfg
    bench.drive_slots()
    burst = bench.new_burst(cfg)
    bench.admit(3, burst)
    bench.queue_frames(burst, gap=(0, 5))
    await bench.run_until(lambda: len(bench.takes) == len(burst.frames), 40000, "the last take")
    last_read = bench.takes[-1] + (1 << cfg["fft_log2"]) * ANTENNAS
    free_before = bench.store_free
    await bench.run_until(lambda: bench.store_free != free_before, 20000, "the release")
    assert bench.cycle == last_read + 3, f"store_free_o rose in cycle {bench.cycle}, last read {last_read}"
    await bench.drain()


@cocotb.test()
async def test_cuts(dut):
    """A live cut limits the replay to the last valid symbol, none_valid drops the burst."""
    bench = Bench(dut, seed=15)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=8)
    bench.slots[0] = cfg
    bench.drive_slots()

    # Cut in mid live pass, last valid symbol 4
    first = bench.new_burst(cfg)
    bench.admit(3, first)
    bench.queue_frames(first, gap=(0, 3), frames=range(0, 9))
    bench.cut(400, first.burst_id, last_valid=4)
    # Dropped while writing
    second = bench.new_burst(cfg)
    bench.admit(10, second)
    bench.queue_frames(second, gap=(0, 3), frames=range(0, 4))
    bench.cut(1200, second.burst_id, none_valid=1)
    # Cut after its frames passed, last valid symbol 0
    third = bench.new_burst(cfg)
    bench.admit(20, third)
    bench.queue_frames(third, gap=(0, 3), frames=range(0, 5))
    bench.cut(2400, third.burst_id, last_valid=0)
    bench.taking = False
    await bench.run(2500)
    bench.taking = True
    await bench.drain()
    assert bench.frames_done == 7 + 3, f"{bench.frames_done} frames replayed"
    log(dut, "cuts: 7 frames up to symbol 4, none of a dropped burst, 3 up to symbol 0")


@cocotb.test()
async def test_late_cut(dut):
    """A cut after the live pass withdraws the offer beyond the new limit."""
    bench = Bench(dut, seed=16)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=6)
    bench.slots[0] = cfg
    bench.drive_slots()
    burst = bench.new_burst(cfg)
    bench.admit(3, burst)
    bench.queue_frames(burst, gap=(0, 0))
    bench.take_delay = (0, 0)
    await bench.run_until(lambda: len(bench.takes) == 3, 20000, "three takes")
    bench.taking = False
    await bench.run_until(lambda: bench.offer_valid, 1000, "the fourth offer")
    bench.cut(bench.cycle + 1, burst.burst_id, last_valid=0)
    await bench.run(3)
    assert not bench.offer_valid, "offer beyond the new limit still valid"
    bench.taking = True
    await bench.drain()
    assert bench.frames_done == 3


@cocotb.test()
async def test_timeout(dut):
    """A replay that makes no progress is aborted with the stated fields and cycle."""
    bench = Bench(dut, seed=17)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=6)
    bench.slots[0] = cfg
    bench.timeout = 50
    bench.drive_slots()

    # No frame ever taken
    first = bench.new_burst(cfg)
    bench.admit(3, first)
    bench.queue_frames(first, gap=(0, 0))
    bench.taking = False
    await bench.run_until(lambda: bench.offer_rises, 20000, "the first offer")
    start = bench.offer_rises[-1] - 2
    bench.expected_aborts.append(start + bench.timeout)
    await bench.run_until(lambda: bench.aborts, 200, "the abort")
    assert bench.aborts[0][1] == dict(burst_id=first.burst_id, slot=0, last_valid=0, none_valid=1, dropped=6)
    await bench.step()
    assert bench.store_free == DEPTH, "store not freed one clock after the abort"

    # Timed out after CES1, CES2 and two data frames
    second = bench.new_burst(cfg)
    bench.admit(bench.cycle + 1, second)
    bench.queue_frames(second, gap=(0, 0))
    bench.taking = True
    await bench.run_until(lambda: len(bench.takes) == 4, 20000, "four takes")
    bench.taking = False
    last_take = bench.takes[-1]
    idle_from = last_take + 128 + 1
    bench.expected_aborts.append(idle_from + bench.timeout)
    await bench.run_until(lambda: len(bench.aborts) == 2, 1000, "the second abort")
    assert bench.aborts[1][1] == dict(burst_id=second.burst_id, slot=0, last_valid=1, none_valid=0, dropped=4)

    # A timeout lowered below the running count fires in the next counted clock
    bench.timeout = 1 << 20
    fourth = bench.new_burst(cfg)
    bench.admit(bench.cycle + 1, fourth)
    bench.queue_frames(fourth, gap=(0, 0))
    await bench.run_until(lambda: bench.offer_rises and bench.offer_rises[-1] > last_take + 200, 20000,
                          "the offer of the fourth burst")
    await bench.run(300)
    bench.timeout = 100
    bench.expected_aborts.append(bench.cycle + 2)
    await bench.run_until(lambda: len(bench.aborts) == 3, 10, "the third abort")

    # A timeout of 0 never fires
    bench.timeout = 0
    third = bench.new_burst(cfg)
    bench.admit(bench.cycle + 1, third)
    bench.queue_frames(third, gap=(0, 0))
    await bench.run(3000)
    assert len(bench.aborts) == 3
    bench.taking = True
    await bench.drain()
    log(dut, "timeout: abort with none valid, abort after symbol 1, no abort with the timeout off")


@cocotb.test()
async def test_reset_mid_replay(dut):
    """rst_n in mid replay empties the store, and an admission in the first clock after it is taken."""
    bench = Bench(dut, seed=18)
    await bench.start()
    cfg = default_cfg(fft_log2=8, cp_len=32, ant_mask=ALL_ANTENNAS, num_symbols=5 if BUILD == "large" else 2)
    bench.slots[0] = cfg
    bench.drive_slots()
    burst = bench.new_burst(cfg)
    bench.admit(3, burst)
    bench.queue_frames(burst, gap=(0, 10))
    other = bench.new_burst(cfg)
    bench.admit(600, other)
    bench.queue_frames(other, gap=(0, 10))
    await bench.run_until(lambda: len(bench.takes) == 3 and bench.current is not None, 40000,
                          "a frame in mid replay")
    await bench.run(17)
    await bench.reset()

    # Admission in the first clock after the release
    after = bench.new_burst(cfg)
    bench.admit_now(after)
    bench.queue_frames(after, gap=(0, 10))
    await bench.drain()
    assert bench.frames_done >= len(after.frames)
    log(dut, "reset: store empty after reset, the next burst replayed whole")


@cocotb.test()
async def test_entries_full(dut):
    """Four held entries close the store even with space left, a release opens it again."""
    bench = Bench(dut, seed=19)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=1)
    bench.slots[0] = cfg
    bench.drive_slots()
    bench.taking = False
    size = replay_need(cfg, ANTENNAS)
    bursts = []
    for index in range(4):
        burst = bench.new_burst(cfg)
        bench.admit(bench.cycle + 1, burst)
        bench.queue_frames(burst, gap=(0, 2))
        bursts.append(burst)
        await bench.run(4)
        expected = 0 if index == 3 else DEPTH - (index + 1) * size
        assert bench.store_free == expected, f"store_free_o {bench.store_free} with {index + 1} entries"
    log(dut, f"entries full: store_free_o 0 with {DEPTH - 4 * size} samples unused")
    await bench.run_until(lambda: bench.offer_valid, 20000, "the first offer")
    bench.taking = True
    await bench.run_until(lambda: bench.store_free == DEPTH - 3 * size, 20000, "the first release")
    await bench.drain()
    assert bench.frames_done == 4 * 3


@cocotb.test()
async def test_drop_held(dut):
    """A cut with none valid drops a held entry whose offer is up, and a younger one keeps its space."""
    bench = Bench(dut, seed=20)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=3)
    bench.slots[0] = cfg
    bench.drive_slots()
    bench.taking = False
    size = replay_need(cfg, ANTENNAS)
    first = bench.new_burst(cfg)
    second = bench.new_burst(cfg)
    third = bench.new_burst(cfg)
    bench.admit(3, first)
    bench.admit(8, second)
    bench.admit(13, third)
    bench.queue_frames(first, gap=(0, 2))
    bench.queue_frames(second, gap=(0, 2), frames=range(0, 2))
    bench.cut(400, second.burst_id, none_valid=1)
    bench.queue_frames(third, gap=(0, 2))
    await bench.run_until(lambda: bench.offer_valid, 20000, "the first offer")
    await bench.run(3000)
    assert bench.store_free == DEPTH - 3 * size, "a dropped entry gave back its space before the older one"
    # Drop the head while its offer is up
    bench.cut(bench.cycle + 1, first.burst_id, none_valid=1)
    await bench.run(2)
    assert bench.offer_valid, "offer withdrawn before cycle x + 2"
    await bench.step()
    assert not bench.offer_valid, "offer of a dropped entry still up in cycle x + 2"
    bench.taking = True
    await bench.drain()
    assert bench.frames_done == len(third.frames), f"{bench.frames_done} frames replayed"
    log(dut, "dropped entries: no frame of them replayed, the third burst whole")


@cocotb.test()
async def test_drop_while_fetching(dut):
    """A cut with none valid just after a take leaves no offer from two clocks after the cut."""
    bench = Bench(dut, seed=21)
    await bench.start()
    cfg = default_cfg(fft_log2=7, cp_len=16, ant_mask=1, num_symbols=3)
    bench.slots[0] = cfg
    bench.drive_slots()
    for delay in (1, 2):
        burst = bench.new_burst(cfg)
        bench.admit(bench.cycle + 1, burst)
        bench.queue_frames(burst, gap=(0, 0))
        bench.taking = True
        await bench.run_until(lambda: bench.expected, 20000, "the first take")
        bench.taking = False
        cut_cycle = bench.cycle + delay
        bench.cut(cut_cycle, burst.burst_id, none_valid=1)
        await bench.run(delay + 1)
        for _ in range(400):
            await bench.step()
            assert not bench.offer_valid, f"offer of a dropped entry in cycle {bench.cycle}, cut in {cut_cycle}"
        await bench.drain()
    assert bench.frames_done == 2
    log(dut, "drop while fetching: no offer from two clocks after the cut, the taken frame left whole")


@cocotb.test()
async def test_random_traffic(dut):
    """Random bursts, cuts and scheduler delays on fixed seeds."""
    await random_traffic(dut, int(os.environ.get("HM_REPLAY_SEED", "5")))


@cocotb.test()
async def test_random_traffic_second_seed(dut):
    """The same traffic on a second seed."""
    await random_traffic(dut, 9)


async def random_traffic(dut, seed):
    rounds = 40 if os.environ.get("HM_FULL") else 16
    log(dut, f"random traffic: seed {seed}, {rounds} bursts")
    bench = Bench(dut, seed=seed)
    rng = bench.rng
    await bench.start()
    bench.take_delay = (0, 200)
    expected_frames = 0
    for round_index in range(rounds):
        log2 = rng.choice((7, 7, 8, 9, rng.randint(7, MAX_LOG2)))
        mask = rng.randint(1, ALL_ANTENNAS)
        n_act = ones(mask)
        most = DEPTH // ((1 << log2) * n_act) - 2
        if most < 1:
            mask, n_act = 1, 1
            most = DEPTH // (1 << log2) - 2
        symbols = rng.randint(1, min(most, rng.choice((3, 12))))
        slot = round_index % 4
        cfg = default_cfg(fft_log2=log2, cp_len=(1 << log2) // rng.choice((4, 8, 16)), ant_mask=mask,
                          num_symbols=symbols)
        drops = {}
        if n_act > 1 and rng.random() < 0.3:
            drops = {rng.randint(0, symbols + 1): 1 << rng.choice(antennas_of(mask))}
        # Wait for the slot to be free and the ring to be idle
        await bench.run_until(lambda: not bench.live and bench.live_frame is None
                              and all(e.slot != slot for e in bench.model.entries), 800000,
                              "a free slot")
        bench.slots[slot] = cfg
        bench.drive_slots()
        await bench.run(3)
        burst = bench.new_burst(cfg, slot=slot, drops=drops)
        stored = fits(cfg, ANTENNAS, bench.store_free)
        bench.admit(bench.cycle + 1, burst, emit=int(not stored), fallback=int(not stored))
        cut = rng.random() < 0.25
        last = len(burst.frames) - 1
        if cut and stored:
            if rng.random() < 0.3:
                keep = rng.randint(0, last)
                bench.queue_frames(burst, frames=range(0, keep + 1))
                bench.cut(bench.cycle + 40, burst.burst_id, none_valid=1)
            else:
                last_valid = rng.randint(0, symbols - 1)
                last = last_valid + 2
                bench.queue_frames(burst, frames=range(0, last + 1))
                bench.cut(bench.cycle + 40, burst.burst_id, last_valid=last_valid)
                expected_frames += last + 1
        else:
            bench.queue_frames(burst)
            if stored:
                expected_frames += last + 1
        log(dut, f"round {round_index}: N = {1 << log2}, mask {mask:#x}, S = {symbols}, "
                 f"{'stored' if stored else 'fallback'}{', cut' if cut and stored else ''}")
    await bench.drain(2000000)
    assert bench.frames_done == expected_frames, f"{bench.frames_done} of {expected_frames} frames"
    assert bench.overlap > 0, "no replay beat left while a live frame was written"
    log(dut, f"random traffic: {bench.frames_done} frames replayed, {bench.overlap} clocks with a live "
             "write and a replay read together")
