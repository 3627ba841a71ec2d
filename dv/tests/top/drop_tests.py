"""Antenna drop tests of hm_top."""

from bisect import bisect_left

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
import replay_tests as replay
import tracking_tests as tracking
from hm_env import ExpectedBurst
from hm_model import airif, receiver, stimulus
from hm_reconfig import UNKNOWN_CUT, latency_bound, symbol_end, validate
from hm_replay_env import ReplayProbe, find_replay
from reconfig_tests import BUILD, bench, clip_samples, full_load_config, irq_mask, status_bits
from stall_tests import DROP_DELAY, DROP_MARGIN, STALL_TIMEOUT_MAX, TIME_MASK, PortWatch

# Any clipped sample in a symbol period drops its antenna, so one sample places the drop
CLIP_LIMIT_ZERO = 0

DATA_FRAME = 2

# Clipped samples that exceed the reset CLIP_LIMIT of 8 in one symbol period, wherever the period boundary falls
CLIP_RUN = 20

# Start the N = 2048 clip run this far into CES1. A burst becomes active only when its candidate is taken,
# about 23 vectors into CES1 at that size, and clipped samples before then are not counted.
CES1_CLIP_OFFSET = 1000


def boundary(start, cfg, frame):
    """First vector, prefix included, of frame symbol `frame` (0 for CES1, 1 for CES2, d + 2 for data symbol d)."""
    n_fft = airif.fft_size(cfg)
    return start + 2 * n_fft + frame * (n_fft + cfg["cp_len"])


def drop_config(log2, cp, tag, **fields):
    fields.setdefault("modulation", airif.QAM16)
    if log2 == 7:
        fields.setdefault("occ_half", 52)
        fields.setdefault("pairs", 4)
    cfg = full_load_config(log2, cp, tag=tag, **fields)
    reason = validate(cfg, BUILD)
    assert reason == 0, f"set 0x{tag:02x} breaks validator rule {reason}"
    return cfg


async def drop_bench(dut, seed, cfg, healthy, clip_limit=CLIP_LIMIT_ZERO):
    tb, h = await bench(dut, seed=seed)
    await h.start(cfg)
    h.start_model()
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    await hm_regs.write(tb, "DROP", STALL_TIMEOUT_MAX | clip_limit << 16)
    h.clip_limit = clip_limit
    watch = PortWatch(h, healthy[0], healthy)
    cocotb.start_soon(watch.run())
    tb.log.info("drop test: N = %d, CP = %d, R = %d, mask 0x%x, CLIP_LIMIT %d, latency bound %d clocks",
                airif.fft_size(cfg), cfg["cp_len"], cfg["sample_period"], cfg["ant_mask"], clip_limit, latency_bound(cfg))
    return tb, h, watch


class Shot:
    """One burst chunk on its way, with the drops placed in it."""

    def __init__(self, h, cfg, late=None, clips=(), ant_drop=(), drop_edges=(), lead=None, tail=200, label="burst"):
        self.cfg = cfg
        self.label = label
        n_fft = airif.fft_size(cfg)
        self.stream = h.burst_chunk([cfg], lead=2 * n_fft + 200 if lead is None else lead, tail=tail)
        self.start = self.stream.bursts[0].start
        for antenna, first, count in clips:
            clip_samples(self.stream, antenna, first(self.start), count)
        self.late = {a: first(self.start) for a, first in (late or {}).items()}
        skips = {a: [(v, self.stream.length - v)] for a, v in self.late.items()}
        self.chunk = h.send_stream(self.stream, cfg["sample_period"], skips=skips)
        (self.item,) = h.plan(self.stream, self.chunk)
        self.item.slot = h.slot
        self.item.ant_drop = ant_drop
        self.item.drop_edges = tuple(drop_edges)
        self.drops = [self.chunk + v for v in self.late.values()]
        self.drops += [self.chunk + first(self.start) + k for _, first, count in clips for k in range(count)]
        h.log.info("%s: late antennas %s, clipped runs %s, burst at chunk vector %d, chunk from vector %d", label,
                   self.late, [(a, first(self.start), count) for a, first, count in clips], self.start, self.chunk)

    def vector(self, chunk_vector):
        return self.chunk + chunk_vector

    async def flags_late(self, watch):
        """STATUS drop flags once the middle of the last data symbol has arrived on a healthy antenna."""
        cfg = self.cfg
        middle = symbol_end(self.start, cfg, cfg["num_symbols"] - 1) - (airif.fft_size(cfg) + cfg["cp_len"]) // 2
        while watch.arrival_clock(self.vector(middle)) is None:
            await ClockCycles(watch.harness.dut.clk, 16)
        return await status_bits(watch.harness.tb)

    def live_requests(self, watch):
        """Request vector of every frame of the chunk, for the model, from the first request that names the frame.

        A replay frame is requested again with its live first_time, later,
        so only the first request of a frame is its live one. A warning
        names a drop that lands within DROP_MARGIN clocks of a request.
        """
        edges = [a + DROP_DELAY for a in watch.arrivals]
        out = {}
        for taken, first in watch.requests:
            position = (first - self.chunk) & TIME_MASK
            if position >= self.stream.length or position in out:
                continue
            out[position] = bisect_left(edges, taken) - self.chunk
            for vector in self.drops:
                edge = watch.arrivals[vector] + DROP_DELAY if vector < len(watch.arrivals) else None
                if edge is not None and abs(edge - taken) <= DROP_MARGIN:
                    watch.harness.log.warning("a drop at vector %d lands %d clocks from the request of the frame at %d",
                                              vector, taken - edge, first)
        return out

    def model(self, h, watch):
        requests = self.live_requests(watch)
        late = {a: [(v, None)] for a, v in self.late.items()}
        h.model_chunk(self.stream, self.cfg, [self.item], late=late, requests=requests)
        h.log.info("%s: records %s", self.label,
                   [(r.header["symbol"], r.header["ant_drop"]) for r in self.item.records if not r.header["abort"]])


async def single_drop(h, watch, shot, want_dropped, clocks=60_000):
    """Finish one burst with a drop: flags, records against the model, counters, LB_RESULT and interrupts."""
    dropped, stalled = await shot.flags_late(watch)
    h.log.info("%s: ANT_DROPPED 0x%x ANT_STALLED 0x%x late in the burst", shot.label, dropped, stalled)
    if dropped != want_dropped or stalled:
        h.board.error(f"{shot.label}: ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x} late in the burst, "
                      f"expected 0x{want_dropped:x} and 0")
    await h.drain()
    if not await h.wait_complete([shot.item], clocks):
        h.board.error(f"{shot.label}: burst did not finish")
    shot.model(h, watch)

    # Check registers once the burst has closed
    await ClockCycles(h.dut.clk, 400)
    h.expected["CNT_BURSTS"] += 1
    h.expected["CNT_ANT_DROPS"] += bin(want_dropped).count("1")
    await h.check_counters(shot.label)
    await h.check_last_burst(shot.item, shot.label, ant_drop=1)
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "ANT_DROP"), shot.label)


def finish(h, watch):
    watch.check()
    h.finish()
    h.log.info("worst latency %s, healthy s_tready low %s clocks", h.board.worst, watch.low)


@cocotb.test()
async def clip_at_symbol_boundary(dut):
    """A clip drop on antenna 3 at the first vector of data symbol 3, N = 128, CP = 8, four antennas at full load."""
    cfg = drop_config(7, 8, 0x70, num_symbols=8)
    tb, h, watch = await drop_bench(dut, seed=91, cfg=cfg, healthy=(0, 1, 2))

    # Frames are requested on or after their first useful sample, so data symbols 3 on lose antenna 3
    clips = [(3, lambda s: boundary(s, cfg, DATA_FRAME + 3), 1)]
    shot = Shot(h, cfg, clips=clips, ant_drop=(3,), drop_edges=range(3), label="clip at the boundary of data symbol 3")
    await single_drop(h, watch, shot, 0b1000)
    finish(h, watch)


@cocotb.test()
async def clip_at_symbol_boundary_2048(dut):
    """A clip drop on antenna 2 at the first vector of data symbol 1, N = 2048, CP = 128, four antennas at full load."""
    cfg = drop_config(11, 128, 0x7B, num_symbols=2)
    tb, h, watch = await drop_bench(dut, seed=90, cfg=cfg, healthy=(0, 1, 3))
    clips = [(2, lambda s: boundary(s, cfg, DATA_FRAME + 1), 1)]
    shot = Shot(h, cfg, clips=clips, ant_drop=(1,), drop_edges=(0,), label="clip at the boundary of data symbol 1")
    await single_drop(h, watch, shot, 0b0100, clocks=160_000)
    finish(h, watch)


@cocotb.test()
async def late_antenna_2048(dut):
    """Antenna 1 goes late at the first vector of data symbol 1, N = 2048, CP = 128, two antennas."""
    cfg = drop_config(11, 128, 0x71, num_symbols=2, ant_mask=0x3)
    tb, h, watch = await drop_bench(dut, seed=92, cfg=cfg, healthy=(0,))
    late = {1: lambda s: boundary(s, cfg, DATA_FRAME + 1)}
    shot = Shot(h, cfg, late=late, ant_drop=(1,), drop_edges=(0,), label="antenna 1 late at data symbol 1")
    await single_drop(h, watch, shot, 0b0010, clocks=160_000)
    finish(h, watch)


@cocotb.test()
async def late_antenna_block(dut):
    """Antenna 1 goes late at data symbol 3 of a block-mode burst, N = 128, two antennas; the replay keeps the live antenna sets."""
    cfg = drop_config(7, 8, 0x72, num_symbols=8, ant_mask=0x3, block_mode=1)
    tb, h, watch = await drop_bench(dut, seed=93, cfg=cfg, healthy=(0,))
    handle = find_replay(dut.u_top)
    assert handle is not None, "hm_top has no hm_replay instance"
    probe = ReplayProbe(dut, handle)
    cocotb.start_soon(probe.run())
    late = {1: lambda s: boundary(s, cfg, DATA_FRAME + 3)}
    shot = Shot(h, cfg, late=late, ant_drop=(3,), drop_edges=range(3), label="antenna 1 late in a block-mode burst")
    await single_drop(h, watch, shot, 0b0010)

    # Check that the burst was stored and replayed whole
    frames = 2 + cfg["num_symbols"]
    tb.log.info("block pass: fallback %s, %d replay frames taken, %d replay aborts", shot.item.fallback, len(probe.takes),
                len(probe.aborts))
    if shot.item.fallback != 0:
        h.board.error(f"the block-mode burst fell back to successive mode (fallback {shot.item.fallback})")
    if len(probe.takes) != frames or probe.aborts:
        h.board.error(f"{len(probe.takes)} replay frames taken and {len(probe.aborts)} aborts, expected {frames} and none")
    finish(h, watch)


@cocotb.test()
async def live_drop_beside_replay(dut):
    """A live burst loses antenna 3 at its CES1 while a four-antenna block burst replays."""
    cfg_a = drop_config(7, 8, 0x73, num_symbols=28, sample_period=8, block_mode=1)
    cfg_b = dict(cfg_a, block_mode=0, num_symbols=12, tag=0x74)
    assert validate(cfg_b, BUILD) == 0
    tb, h, watch = await drop_bench(dut, seed=94, cfg=cfg_a, healthy=(0, 1, 2))
    handle = find_replay(dut.u_top)
    assert handle is not None, "hm_top has no hm_replay instance"
    probe = ReplayProbe(dut, handle)
    cocotb.start_soon(probe.run())
    probe_origin = h.now()

    # Send the block burst and switch to successive mode once its last useful sample is in
    one = Shot(h, cfg_a, tail=40, label="block burst A")
    one.item.kept = UNKNOWN_CUT
    last = one.vector(symbol_end(one.start, cfg_a, cfg_a["num_symbols"] - 1))
    while watch.arrival_clock(last) is None:
        await ClockCycles(dut.clk, 16)
    reason = await hm_regs.configure(tb, cfg_b)
    assert reason == 0, f"successive set rejected with reason {reason}"
    h.active = cfg_b
    h.slot = await h.active_slot()
    tb.log.info("successive set applied at clock %d, %d replay frames of A taken so far", h.now(), len(probe.takes))

    # Every frame of the live burst is requested after its CES1 begins, so all of them leave antenna 3 out
    late = {3: lambda s: boundary(s, cfg_b, 0)}
    two = Shot(h, cfg_b, late=late, ant_drop=(0,), label="live burst B, antenna 3 late at CES1")
    dropped, stalled = await two.flags_late(watch)
    if dropped != 0b1000 or stalled:
        h.board.error(f"B: ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x} late in the burst, expected 0x8 and 0")
    await h.drain()

    # Wait for B and for A's replay to finish or abort
    frames = 2 + cfg_a["num_symbols"]
    for _ in range(400_000 // 200):
        replay_over = len(one.item.symbols) == cfg_a["num_symbols"] or one.item.aborts
        if (replay_over and two.item.complete) or tb.watchdog.failed:
            break
        await ClockCycles(dut.clk, 200)
    b_first = watch.arrival_clock(two.vector(two.start))
    during = [c for c in probe.takes if c + probe_origin > b_first]
    tb.log.info("A: %d replay frames taken, %d after B's first sample, %d aborts; A records %d, abort %s",
                len(probe.takes), len(during), len(probe.aborts), len(one.item.symbols), bool(one.item.aborts))
    if not two.item.complete:
        h.board.error("live burst B did not finish")
    if not during:
        h.board.error("A's replay had ended before B's first sample, so the case was not reached")

    # Accept a replay timeout of A, which then closes with its abort record and cause 5
    if one.item.aborts:
        abort = one.item.aborts[0]
        tb.log.info("A's replay aborted: last valid %d, none valid %d", abort["symbol"], abort["none_valid"])
        one.item.records = [r for r in one.item.records if not r.header["abort"]]
        h.expected["CNT_ABORTS"] += 1
        h.expected["CNT_REPLAY_TIMEOUTS"] += 1
        h.expected["CNT_DROPPED_SYMBOLS"] += cfg_a["num_symbols"] - one.item.kept
        if len(probe.aborts) != 1:
            h.board.error(f"A closed with an abort record but hm_replay raised {len(probe.aborts)} aborts")
    else:
        one.item.kept = None
        if len(probe.takes) != frames:
            h.board.error(f"{len(probe.takes)} replay frames of A taken, expected {frames}")
    one.model(h, watch)
    two.model(h, watch)

    # Check counters and interrupts
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += 2
    h.expected["CNT_ANT_DROPS"] += 1
    await h.check_counters("replay beside a live drop")
    pending = irq_mask("COMMIT_APPLIED", "BURST_ADMITTED", "BURST_DONE", "ANT_DROP")
    if one.item.aborts:
        pending |= irq_mask("BURST_ABORT")
    await h.check_irq(pending, "replay beside a live drop")
    finish(h, watch)


@cocotb.test()
async def clip_on_last_symbol(dut):
    """A clip drop on antenna 1 at the first vector of the last data symbol, N = 128, CP = 8, four antennas at full load."""
    cfg = drop_config(7, 8, 0x75, num_symbols=8)
    tb, h, watch = await drop_bench(dut, seed=95, cfg=cfg, healthy=(0, 2, 3))
    last = cfg["num_symbols"] - 1
    clips = [(1, lambda s: boundary(s, cfg, DATA_FRAME + last), 1)]
    shot = Shot(h, cfg, clips=clips, ant_drop=(last,), drop_edges=range(last), label="clip at the last data symbol")
    await single_drop(h, watch, shot, 0b0010)
    finish(h, watch)


@cocotb.test()
async def clip_between_ces(dut):
    """A clip drop on antenna 2 at the first vector of CES2: the bank takes the antennas of both CES frames, every data record is flagged."""
    cfg = drop_config(7, 8, 0x76, num_symbols=6, sample_period=8)
    tb, h, watch = await drop_bench(dut, seed=96, cfg=cfg, healthy=(0, 1, 3))
    edge = lambda s: boundary(s, cfg, 1)
    shot = Shot(h, cfg, clips=[(2, edge, 1)], ant_drop=(0,), label="clip at the boundary of CES2")
    await single_drop(h, watch, shot, 0b0100)

    # Check that CES1 was requested before the drop and CES2 after it, so the two CES frames differ
    drop_clock = watch.arrival_clock(shot.vector(edge(shot.start))) + DROP_DELAY
    taken = {}
    for clock, first in watch.requests:
        position = (first - shot.chunk) & TIME_MASK
        for frame in (0, 1):
            if position == receiver.frame_first(shot.start, cfg, frame):
                taken.setdefault(frame, clock)
    tb.log.info("CES1 taken %s clocks and CES2 %s clocks from the drop", *[taken[f] - drop_clock if f in taken else None
                                                                          for f in (0, 1)])
    if 0 not in taken or 1 not in taken:
        h.board.error(f"CES requests seen for frames {sorted(taken)} only")
    elif not taken[0] < drop_clock < taken[1]:
        h.board.error("CES1 and CES2 were not requested on either side of the drop, so the case was not reached")
    finish(h, watch)


@cocotb.test()
async def late_inside_symbol_block(dut):
    """Antenna 1 goes late in the middle of data symbol 3 of a block-mode burst; the replay keeps each live frame's antennas and zeros."""
    cfg = drop_config(7, 8, 0x77, num_symbols=8, ant_mask=0x3, block_mode=1)
    tb, h, watch = await drop_bench(dut, seed=97, cfg=cfg, healthy=(0,))
    handle = find_replay(dut.u_top)
    assert handle is not None, "hm_top has no hm_replay instance"
    probe = ReplayProbe(dut, handle)
    cocotb.start_soon(probe.run())

    # The frame of data symbol 3 keeps the antenna with zeros when it was requested before the drop
    middle = cfg["cp_len"] + airif.fft_size(cfg) // 2
    late = {1: lambda s: boundary(s, cfg, DATA_FRAME + 3) + middle}
    shot = Shot(h, cfg, late=late, ant_drop=(4,), drop_edges=range(4), label="antenna 1 late inside data symbol 3")
    await single_drop(h, watch, shot, 0b0010)
    frames = 2 + cfg["num_symbols"]
    tb.log.info("block pass: fallback %s, %d replay frames taken, %d replay aborts", shot.item.fallback, len(probe.takes),
                len(probe.aborts))
    if shot.item.fallback != 0:
        h.board.error(f"the block-mode burst fell back to successive mode (fallback {shot.item.fallback})")
    if len(probe.takes) != frames or probe.aborts:
        h.board.error(f"{len(probe.takes)} replay frames taken and {len(probe.aborts)} aborts, expected {frames} and none")
    finish(h, watch)


@cocotb.test()
async def late_in_training(dut):
    """Antenna 2 goes late in the middle of the training block; the burst locks on the others and every record is flagged."""
    cfg = drop_config(7, 8, 0x78, num_symbols=6, sample_period=8)
    tb, h, watch = await drop_bench(dut, seed=98, cfg=cfg, healthy=(0, 1, 3))
    late = {2: lambda s: s + airif.fft_size(cfg)}
    shot = Shot(h, cfg, late=late, ant_drop=(0,), label="antenna 2 late in the training block")
    await single_drop(h, watch, shot, 0b0100)
    finish(h, watch)


async def watch_ready(dut, antennas, low):
    """Count the clocks out of reset in which s_tready of each healthy antenna is low."""
    readies = {a: getattr(dut, f"s_ant{a}_tready") for a in antennas}
    while True:
        await RisingEdge(dut.clk)
        if not int(dut.rst_n.value):
            continue
        for a, ready in readies.items():
            if not int(ready.value):
                low[a] += 1


async def watch_activity(tb, rises):
    """Note the clock, on the port taps' count, of every rise of burst_active at hm_ingress."""
    active = tb.dut.u_top.u_ingress.burst_active_i
    before = 0
    while True:
        await RisingEdge(tb.dut.clk)
        now = int(active.value)
        if now and not before:
            rises.append(tb.taps.clock)
        before = now


@cocotb.test()
async def live_drop_beside_replay_2048(dut):
    """A live burst loses antenna 1 at its CES1 while a two-antenna block burst replays, N = 2048, CP = 128."""
    tb = await replay.bench(dut, seed=99, watchdog_cycles=400_000)
    cfg_a = replay.block_config(11, 128, 0x3, 2, 0x79, sample_period=4)
    cfg_b = dict(cfg_a, block_mode=0, num_symbols=4, tag=0x7A)
    low = {0: 0}
    cocotb.start_soon(watch_ready(dut, (0,), low))
    rises = []
    cocotb.start_soon(watch_activity(tb, rises))
    tb.set_pacing(cfg_a["sample_period"])
    period = replay.period_clocks(cfg_a)
    tb.log.info("N=2048 CP=128 mask 0x3 R=4: A stores %d symbols, B has %d, T=%d clocks, bound %d clocks",
                cfg_a["num_symbols"], cfg_b["num_symbols"], period, 2 * period + replay.LATENCY_MARGIN)

    # Send A, switch to successive mode once A's samples are in, and send B right behind it
    await replay.configure(tb, cfg_a)
    stream_a, offset_a = replay.queue(tb, cfg_a, [replay.scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)
    await replay.configure_after(tb, cfg_b, stream_a, offset_a)
    stream_b = stimulus.burst_stream([cfg_b], [replay.scenario(cfg_b, tb)], tb.num_antennas, tb.rng, gap=600, tail=600,
                                     lead=60)
    start_b = stream_b.bursts[0].start

    # Clip inside CES1, where B is active and before the time rule lets its CES1 frame start
    clip_first = boundary(start_b, cfg_b, 0) + CES1_CLIP_OFFSET
    clip_samples(stream_b, 1, clip_first, CLIP_RUN)
    offset_b = tb.stream.vectors
    tb.scoreboard.expect(ExpectedBurst(cfg_b, stream_b.bursts[0].burst))
    tb.log.info("B at vector %d, %d full-scale samples on antenna 1 from vector %d of its CES1", offset_b + start_b,
                CLIP_RUN, CES1_CLIP_OFFSET)
    tb.send(stream_b.re, stream_b.im)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + cfg_b["num_symbols"]
    await replay.finish(tb, count, 20 * count * period + 80_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    replay.check_delivery(tb)
    replay.check_flags(tb, 0, 0)
    replay.check_flags(tb, 1, 0)
    await replay.check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0,
                                CNT_REPLAY_TIMEOUTS=0)
    drops = await hm_regs.read(tb, "CNT_ANT_DROPS")
    assert drops == 1, f"CNT_ANT_DROPS reads {drops}, expected 1"

    # Every frame of B is requested after its CES1 begins, so each record of B carries the drop flag
    flags = {b: [r.header["ant_drop"] for r in replay.burst_records(tb, b) if not r.header["abort"]] for b in (0, 1)}
    tb.log.info("antenna-drop flags: A %s, B %s", flags[0], flags[1])
    assert not any(flags[0]) and all(flags[1]), f"antenna-drop flags A {flags[0]}, B {flags[1]}"

    # Check the latency of every data symbol of B and that A replayed beside it
    bound = 2 * period + replay.LATENCY_MARGIN
    start = offset_b + start_b
    clocks = tb.taps.vector_clock
    latencies = [tb.taps.record_end[(1, d)] - clocks[replay.last_useful_vector(cfg_b, start, d)]
                 for d in range(cfg_b["num_symbols"])]
    b_ces1 = clocks[start + 2 * airif.fft_size(cfg_b) - 1]
    clipped = clocks[offset_b + clip_first]
    rise = max((c for c in rises if c < clipped), default=None)
    tb.log.info("burst_active rose %s clocks before the first clipped sample arrived",
                None if rise is None else clipped - rise)
    assert rise is not None and rise > clocks[start], "B was not active when the clipped samples arrived"
    beside = [c for c in tb.probe.takes if c > b_ces1] if tb.probe is not None else []
    frames = 2 + cfg_a["num_symbols"]
    tb.log.info("B latencies %s, bound %d; %d replay frames of A taken, %d after B's last training sample, %d aborts; "
                "healthy s_tready low %s clocks", latencies, bound, len(tb.probe.takes) if tb.probe else 0, len(beside),
                len(tb.probe.aborts) if tb.probe else 0, low)
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    assert len(tb.probe.takes) == frames and not tb.probe.aborts, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    assert beside, "A's replay had ended before B's CES1, so the case was not reached"
    assert not low[0], f"s_ant0_tready was low for {low[0]} clocks"
    assert max(latencies) <= bound, f"symbol {latencies.index(max(latencies))} of B took {max(latencies)} clocks, bound {bound}"
