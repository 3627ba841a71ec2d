"""Top-level tests of late antennas in the join."""

from bisect import bisect_left

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
from hm_model import airif, receiver, stimulus
from hm_reconfig import kept_symbols, latency_bound, symbol_end
from reconfig_tests import bench, clip_samples, full_load_config, irq_mask, status_bits

N_LOG2 = 7
CP = 8
STALL_TIMEOUT_MAX = 0xFFFF
CLIP_LIMIT_LOW = 2
TIME_MASK = (1 << 24) - 1

# A vector starts K + 3 clocks after its sample is accepted, and a late antenna
# is dropped two clocks after the vector start (Ingress section, Join and Drops)
DROP_DELAY = 9
DROP_MARGIN = 4

# A late antenna comes back this many vectors after the burst's last useful
# sample, when burst_active has long fallen
REJOIN_AFTER = 40


def stall_config(**fields):
    """N = 128, CP = 8, four antennas at R = 4, so the join has no spare clock."""
    fields.setdefault("modulation", airif.QAM16)
    return full_load_config(N_LOG2, CP, tag=0x60, num_symbols=8, occ_half=52, pairs=4, **fields)


def gap_vector(start, cfg, symbol):
    """A vector between the frames of data symbols `symbol` - 1 and `symbol`.

    No frame reads it, so an antenna that goes late there puts no zero into
    a frame that keeps it.
    """
    return receiver.frame_first(start, cfg, symbol + 2) - cfg["cp_len"] // 2


class PortWatch:
    """Arrival clock of every vector on one healthy antenna, the clocks in which a healthy s_tready is low, and
    the clock at which every frame request is taken.

    The Ingress section leaves the request clock of a frame open at full load,
    where frames queue behind acquisition, so the test reads it and applies
    the drop rule to it: a drop of vector v takes effect DROP_DELAY clocks
    after v arrives at the ports, and a frame leaves the antenna out when
    its request is taken later than that. A request can wait with its valid
    high for the frame before it, so the clock at which it is taken is the
    one that counts.
    """

    def __init__(self, harness, reference, healthy):
        self.harness = harness
        dut = harness.dut
        self.valid = getattr(dut, f"s_ant{reference}_tvalid")
        self.ready = getattr(dut, f"s_ant{reference}_tready")
        self.healthy = {a: getattr(dut, f"s_ant{a}_tready") for a in healthy}
        top = dut.u_top
        self.req_valid, self.req_ready, self.req = top.req_valid, top.req_ready, top.req
        self.time_shift = len(self.req) - 25
        self.replay_shift = len(self.req) - 1
        self.arrivals = []
        self.requests = []
        self.low = {a: 0 for a in healthy}
        self.first_low = {}
        harness.board.arrival_clock = self.arrival_clock

    def arrival_clock(self, vector):
        return self.arrivals[vector] if vector < len(self.arrivals) else None

    async def run(self):
        dut = self.harness.dut
        while True:
            await RisingEdge(dut.clk)
            now = self.harness.now()
            if int(self.valid.value) and int(self.ready.value):
                self.arrivals.append(now)
            # Keep live requests only, because a replay frame combines the set of its live frame
            if int(self.req_valid.value) and int(self.req_ready.value):
                word = int(self.req.value)
                if not word >> self.replay_shift & 1:
                    self.requests.append((now, word >> self.time_shift & TIME_MASK))
            if not int(dut.rst_n.value):
                continue
            for a, ready in self.healthy.items():
                if not int(ready.value):
                    self.low[a] += 1
                    self.first_low.setdefault(a, now)

    def request_vectors(self, chunk, length, drops=()):
        """Request vector of every frame of the chunk, in chunk vectors, for the model.

        A warning names any drop vector in `drops` (global) that lands within
        DROP_MARGIN clocks of a request, where the outcome is not certain.
        """
        out = {}
        edges = [a + DROP_DELAY for a in self.arrivals]
        for taken, first in self.requests:
            position = (first - chunk) & TIME_MASK
            if position >= length:
                continue
            out[position] = bisect_left(edges, taken) - chunk
            for vector in drops:
                edge = self.arrivals[vector] + DROP_DELAY if vector < len(self.arrivals) else None
                if edge is not None and abs(edge - taken) <= DROP_MARGIN:
                    self.harness.log.warning("a drop at vector %d lands %d clocks from the request of the frame at %d",
                                             vector, taken - edge, first)
        return out

    def check(self):
        for a, clocks in self.low.items():
            if clocks:
                self.harness.board.error(f"s_ant{a}_tready of a healthy antenna was low for {clocks} clocks, "
                                         f"first at clock {self.first_low[a]}")


async def stall_bench(dut, seed, timeout, clip_limit=8, reference=0, healthy=(0, 3), cfg=None):
    tb, h = await bench(dut, seed=seed)
    cfg = cfg or stall_config()
    await h.start(cfg)
    h.start_model()
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    await hm_regs.write(tb, "DROP", timeout | clip_limit << 16)
    h.clip_limit = clip_limit
    watch = PortWatch(h, reference, healthy)
    cocotb.start_soon(watch.run())
    tb.log.info("stall test: N = %d, CP = %d, R = %d, block mode %d, four antennas, STALL_TIMEOUT %d, CLIP_LIMIT %d, "
                "latency bound %d clocks", airif.fft_size(cfg), cfg["cp_len"], cfg["sample_period"], cfg["block_mode"],
                timeout, clip_limit, latency_bound(cfg))
    return tb, h, cfg, watch


async def run_burst(h, watch, cfg, late=None, returns=None, clips=(), ant_drop=None, label="burst"):
    """Send one burst chunk with antennas going late at the given vectors and clipped runs; check it against the model.

    `late` maps an antenna to its first missing vector in the chunk. Its
    source delivers nothing from there to the end of the chunk, or up to the
    vector that `returns` gives, from which it delivers in step with the
    others again, so that it is realigned at that vector. The model
    decides which records lose an antenna, because the frames queue behind
    acquisition at full load, so `ant_drop` is checked only when it is given.
    """
    late = late or {}
    returns = returns or {}
    period = cfg["sample_period"]
    stream = h.burst_chunk([cfg], lead=2 * airif.fft_size(cfg) + 200, tail=200)
    start = stream.bursts[0].start
    for antenna, first, count in clips:
        clip_samples(stream, antenna, first(start), count)
    vectors = {a: first(start) for a, first in late.items()}
    ends = {a: returns[a](start) if a in returns else None for a in vectors}
    skips = {a: [(v, (ends[a] or stream.length) - v)] for a, v in vectors.items()}
    holds = {a: [(v, (ends[a] - v) * period)] for a, v in vectors.items() if ends[a] is not None}
    chunk = h.send_stream(stream, period, skips=skips, holds=holds)
    (item,) = h.plan(stream, chunk)
    item.slot = h.slot
    item.ant_drop = ant_drop
    h.log.info("%s: late antennas %s, back at %s, clipped runs %s, from chunk vector %d", label, vectors, ends,
               [(a, f(start), c) for a, f, c in clips], chunk)

    # Read the live flags once the middle of the last data symbol has arrived on a healthy antenna
    symbol = airif.fft_size(cfg) + cfg["cp_len"]
    middle = chunk + start + 2 * airif.fft_size(cfg) + (cfg["num_symbols"] + 1) * symbol + symbol // 2
    while watch.arrival_clock(middle) is None:
        await ClockCycles(h.dut.clk, 16)
    flags = await status_bits(h.tb)
    await h.drain()
    if not await h.wait_complete([item], 60_000):
        h.board.error(f"{label}: burst did not finish")
    drops = [chunk + v for v in vectors.values()] + [chunk + f(start) + k for _, f, count in clips for k in range(count)]
    requests = watch.request_vectors(chunk, stream.length, drops)
    h.model_chunk(stream, cfg, [item], late={a: [(v, ends[a])] for a, v in vectors.items()}, requests=requests)
    h.log.info("%s: records %s, ANT_DROPPED 0x%x ANT_STALLED 0x%x late in the burst", label,
               [(r.header["symbol"], r.header["ant_drop"]) for r in item.records], *flags)
    return stream, item, flags


async def check_drops(h, count, label):
    value = await hm_regs.read(h.tb, "CNT_ANT_DROPS")
    if value != count:
        h.board.error(f"{label}: CNT_ANT_DROPS reads {value}, expected {count}")


def finish(h, watch):
    watch.check()
    h.finish()
    h.log.info("worst latency %s, healthy s_tready low %s clocks", h.board.worst, watch.low)


@cocotb.test()
async def stall_two_late(dut):
    """One antenna goes late mid-burst at the largest stall timeout, then a second one; the burst follows the model."""
    tb, h, cfg, watch = await stall_bench(dut, seed=81, timeout=STALL_TIMEOUT_MAX)

    # Antenna 1 stops before data symbol 1, antenna 2 before data symbol 3
    late = {1: lambda s: gap_vector(s, cfg, 1), 2: lambda s: gap_vector(s, cfg, 3)}
    _, item, (dropped, stalled) = await run_burst(h, watch, cfg, late=late, label="two late antennas")
    if dropped != 0b0110 or stalled:
        h.board.error(f"ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x} late in the burst, expected 0x6 and 0")
    await check_drops(h, 2, "two late antennas")
    finish(h, watch)


@cocotb.test()
async def stall_rejoin(dut):
    """A stalled antenna rejoins between bursts, and the next burst is whole on every antenna."""
    timeout = 1000
    tb, h, cfg, watch = await stall_bench(dut, seed=82, timeout=timeout, healthy=(0, 1, 3))

    # Antenna 2 stops before data symbol 2 and comes back in step 40 vectors after the burst
    late = {2: lambda s: gap_vector(s, cfg, 2)}
    back = {2: lambda s: symbol_end(s, cfg, cfg["num_symbols"] - 1) + REJOIN_AFTER}
    _, _, (dropped, stalled) = await run_burst(h, watch, cfg, late=late, returns=back, label="antenna 2 late")
    if stalled != 0b0100 or dropped != 0b0100:
        h.board.error(f"late in the burst ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x}, expected 0x4 and 0x4")
    dropped, stalled = await status_bits(tb)
    tb.log.info("after the burst: ANT_DROPPED 0x%x ANT_STALLED 0x%x", dropped, stalled)
    if stalled or dropped:
        h.board.error(f"after the rejoin ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x}, expected 0")
    await run_burst(h, watch, cfg, ant_drop=(), label="burst after the rejoin")
    await check_drops(h, 1, "rejoin")
    finish(h, watch)


@cocotb.test()
async def stall_with_clip(dut):
    """A clip drop on antenna 3 while antenna 1 is late; both leave combining and the burst follows the model."""
    tb, h, cfg, watch = await stall_bench(dut, seed=83, timeout=STALL_TIMEOUT_MAX, clip_limit=CLIP_LIMIT_LOW,
                                          healthy=(0, 3))
    late = {1: lambda s: gap_vector(s, cfg, 1)}
    clips = [(3, lambda s: gap_vector(s, cfg, 3) - 3, 6)]
    _, item, (dropped, stalled) = await run_burst(h, watch, cfg, late=late, clips=clips, label="late and clipped")
    if dropped != 0b1010:
        h.board.error(f"ANT_DROPPED 0x{dropped:x} late in the burst, expected 0xa")
    await check_drops(h, 2, "late and clipped")
    finish(h, watch)


@cocotb.test()
async def stall_block_replay(dut):
    """A block-mode burst with a late antenna is stored with every lane, and its replay combines as the live frames did."""
    cfg = stall_config(block_mode=1, sample_period=8)
    tb, h, cfg, watch = await stall_bench(dut, seed=85, timeout=STALL_TIMEOUT_MAX, cfg=cfg)

    # Antenna 1 stops before data symbol 2, so the stored frames hold its zero lane from there on
    late = {1: lambda s: gap_vector(s, cfg, 2)}
    _, item, (dropped, stalled) = await run_burst(h, watch, cfg, late=late, label="late antenna in a stored burst")
    if dropped != 0b0010 or stalled:
        h.board.error(f"ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x} late in the burst, expected 0x2 and 0")
    if item.fallback != 0:
        h.board.error("the burst ran in successive mode, so its replay was not checked")
    tb.log.info("stored burst: records %s", [(r.header["symbol"], r.header["fallback"], r.header["ant_drop"])
                                             for r in item.records])
    await check_drops(h, 1, "late antenna in a stored burst")
    finish(h, watch)


@cocotb.test()
async def preempt_clip_not_inherited(dut):
    """A burst that cuts into an earlier one does not inherit the earlier burst's clip drop."""
    tb, h, cfg, watch = await stall_bench(dut, seed=84, timeout=STALL_TIMEOUT_MAX, clip_limit=CLIP_LIMIT_LOW,
                                          healthy=(0, 1, 2, 3))
    n_fft = airif.fft_size(cfg)
    symbol = n_fft + cfg["cp_len"]

    # The new burst's training block starts in the middle of the old burst's data symbol 3
    one = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)
    two = h.burst_chunk([cfg], lead=0, tail=200)
    old_start = one.bursts[0].start
    cut = old_start + 2 * n_fft + 5 * symbol + symbol // 2
    clip_samples(one, 3, gap_vector(old_start, cfg, 1) - 3, 6)
    re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
    im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
    placed = stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)
    stream = stimulus.Stream(re, im, [one.bursts[0], placed])
    chunk = h.send_stream(stream, cfg["sample_period"])
    items = h.plan(stream, chunk)
    for item in items:
        item.slot = h.slot
    old, new = items
    old.kept = kept_symbols(old.start, cfg, new.start)
    old.cut_optional = True
    old.ant_drop = None
    new.ant_drop = ()
    tb.log.info("old burst clipped on antenna 3 before data symbol 1, cut by a new burst at chunk vector %d, %d symbols kept",
                cut, old.kept)
    await h.drain()
    if not await h.wait_complete(items, 80_000):
        h.board.error("the two bursts did not finish")
    clipped = [chunk + gap_vector(old_start, cfg, 1) - 3 + k for k in range(6)]
    h.model_chunk(stream, cfg, items, requests=watch.request_vectors(chunk, stream.length, clipped))
    for item in items:
        tb.log.info("burst %s: records %s", item.burst_id,
                    [(r.header["symbol"], r.header["abort"], r.header["ant_drop"]) for r in item.records])
    await check_drops(h, 1, "preemption")
    finish(h, watch)
