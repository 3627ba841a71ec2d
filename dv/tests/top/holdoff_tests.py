"""Top-level tests of a held-off LLR output."""

import itertools
import os
from bisect import bisect_right

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
import replay_tests as replay
import tracking_tests as tracking
from hm_env import Scoreboard
from hm_model import airif, receiver
from hm_model import replay as store
from hm_monitors import DESC_FIELDS, KIND_DATA, struct_width, unpack

LATENCY_MARGIN = 600
IRQ_OVERFLOW = 1 << 7
CAUSE_OVERFLOW = 2
RING_DEPTH = 4096

# Clocks by which a live request may trail the latest one of A's live pass, for the 3 to 5 clocks of the raise
REQUEST_TOLERANCE = 4
TIME_MASK = (1 << 24) - 1

# Antenna mask, sample period and stored symbols of A, each filling the store, with the seed of each case
HALF_RATE_CASES = {
    "four": (0xF, 8, 30, 531),
    "two": (0x3, 4, 62, 533),
}


class OutputProbe:
    """Clock of every LLR beat the output refused and of the first offer of every record header."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.refused = []
        self.offered = {}

    async def run(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            self.clock += 1
            if not int(dut.m_llr_tvalid.value):
                continue
            if not int(dut.m_llr_tready.value):
                self.refused.append(self.clock)
            if int(dut.m_llr_tuser.value):
                word = int(dut.m_llr_tdata.value)
                self.offered.setdefault((word & 0xFF, (word >> 8) & 0x3FF, (word >> 36) & 1), self.clock)

    def refused_between(self, first, last):
        """Refused beats after clock `first` up to clock `last`."""
        return bisect_right(self.refused, last) - bisect_right(self.refused, first)


class RequestProbe:
    """Clock, context, burst id, kind and first sample of every frame request taken."""

    def __init__(self, dut):
        self.dut = dut
        top = dut.u_top
        self.valid, self.ready, self.request = top.req_valid, top.req_ready, top.req
        self.first_shift = len(self.request) - 25
        self.desc_mask = (1 << struct_width(DESC_FIELDS)) - 1
        self.clock = 0
        self.taken = []

    async def run(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.clock += 1
            if int(self.valid.value) and int(self.ready.value):
                word = int(self.request.value)
                desc = unpack(word & self.desc_mask, DESC_FIELDS)
                first = word >> self.first_shift & TIME_MASK
                self.taken.append((self.clock, desc["replay"], desc["burst_id"], desc["kind"], desc["symbol"], first))

    def waits(self, burst_id, cfg, vector_clock):
        """Clocks from the arrival of the vector at which the time rule lets each live data frame start to its request."""
        out = []
        for clock, replay, burst, kind, symbol, first in self.taken:
            if replay or burst != burst_id or kind != KIND_DATA:
                continue
            vector = receiver.request_vector(first, cfg)
            if vector < len(vector_clock):
                out.append((symbol, clock - vector_clock[vector]))
        return out


def half_rate(tb):
    """Let the sink take one beat in two."""
    tb.sink.set_pause_generator(itertools.cycle((True, False)))


def start_probes(tb):
    output, requests = OutputProbe(tb.dut), RequestProbe(tb.dut)
    cocotb.start_soon(output.run())
    cocotb.start_soon(requests.run())
    return output, requests


@cocotb.test()
async def live_during_replay_half_rate(dut):
    """Output taking one beat in two, a live burst during a replay that fills the store, N = 128, CP = 8."""
    mask, sample_period, symbols, seed = HALF_RATE_CASES[os.environ.get("HM_HOLDOFF_CASE", "four")]
    tb = await replay.bench(dut, seed=seed, watchdog_cycles=400_000)
    probe, requests = start_probes(tb)

    # Four antennas can meet a replay only at R = 8, the heaviest load the REPLAY_SLOT rule allows.
    # Two antennas at R = 4 are the case in which a live frame could wait for a replay credit.
    cfg_a = replay.block_config(7, 8, mask, symbols, 0x62, sample_period=sample_period)
    cfg_b = dict(cfg_a, block_mode=0, num_symbols=12, tag=0x63)
    assert store.burst_samples(cfg_a) == store.STORE_DEPTH[tb.num_antennas], "A does not fill the store exactly"
    period = replay.period_clocks(cfg_a)
    bound = 2 * period + LATENCY_MARGIN
    tb.log.info("N=%d CP=%d mask 0x%x R=%d, A stores %d symbols, B has %d, T=%d clocks, bound %d clocks",
                airif.fft_size(cfg_a), cfg_a["cp_len"], cfg_a["ant_mask"], cfg_a["sample_period"], cfg_a["num_symbols"],
                cfg_b["num_symbols"], period, bound)
    tb.set_pacing(cfg_a["sample_period"])
    half_rate(tb)

    # Send A, switch to successive mode once its samples are in and send B right behind it
    await replay.configure(tb, cfg_a)
    stream_a, offset_a = replay.queue(tb, cfg_a, [replay.scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)
    await replay.configure_after(tb, cfg_b, stream_a, offset_a)
    stream_b, offset_b = replay.queue(tb, cfg_b, [replay.scenario(cfg_b, tb)], lead=60)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + cfg_b["num_symbols"]
    await replay.finish(tb, count, 40 * count * period + 80_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    replay.check_delivery(tb)
    replay.check_flags(tb, 0, 0)
    replay.check_flags(tb, 1, 0)
    await replay.check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0,
                                CNT_REPLAY_TIMEOUTS=0)

    # Take out of each latency the beats that the output refused after the symbol's last sample.
    # Every refusal holds the whole stream for one clock, so what remains is the latency the
    # receiver itself gives a record behind a full-rate output.
    start = offset_b + stream_b.bursts[0].start
    clocks = tb.taps.vector_clock
    rows = []
    for d in range(cfg_b["num_symbols"]):
        last_sample = clocks[replay.last_useful_vector(cfg_b, start, d)]
        end = tb.taps.record_end[(1, d)]
        refused = probe.refused_between(last_sample, end)
        offered = probe.offered[(1, d, 0)] - last_sample
        rows.append((d, end - last_sample, refused, end - last_sample - refused, offered))
    tb.log.info("symbol  latency  refused  less refused  header offered")
    for row in rows:
        tb.log.info("%6d  %7d  %7d  %12d  %14d", *row)
    worst = max(rows, key=lambda row: row[3])
    tb.log.info("live symbols of B: worst %d clocks less refused beats (symbol %d), bound %d", worst[3], worst[0], bound)

    # Compare the request delays of B's live frames with those of A's live pass, which met no replay
    alone = requests.waits(0, cfg_a, clocks)
    beside = requests.waits(1, cfg_b, clocks)
    tb.log.info("request delay after the time rule (symbol, clocks): A's live pass %s, B %s", alone, beside)
    tb.log.info("request delay: A's live pass at most %d clocks, B at most %d clocks",
                max(w for _, w in alone), max(w for _, w in beside))

    # Check that the replay ran beside B and finished
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    frames = 2 + cfg_a["num_symbols"]
    b_ces1 = clocks[start + 2 * airif.fft_size(cfg_b) - 1]
    overlap = [c for c in tb.probe.takes if c > b_ces1]
    tb.log.info("%d replay frames taken, %d after B's last training sample, output refused %d beats in all",
                len(tb.probe.takes), len(overlap), len(probe.refused))
    assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    assert overlap, "the replay ended before B's training block, so the live frames never met it"
    assert not tb.probe.aborts, "A's replay timed out"
    replay.check_replay_words(tb, 0, frames - 1)
    assert worst[3] <= bound, f"live symbol {worst[0]} took {worst[3]} clocks less refused beats, bound {bound}"

    # Leave out each burst's first data frame, which carries the backlog of acquisition
    allowed = max(w for d, w in alone if d >= 1) + REQUEST_TOLERANCE
    waited = [(d, w) for d, w in beside if d >= 1 and w > allowed]
    assert not waited, f"live frames of B (symbol, clocks) requested later than {allowed} clocks after the time rule: {waited}"


class DeferredScoreboard(Scoreboard):
    """Keep the records for a comparison after the run, once the cuts are known."""

    def set_model(self, run, stream=None):
        pass

    def check(self, record):
        pass


class CutReceiver(receiver.Receiver):
    """The model with cuts that it cannot place itself, given as kept data symbols per burst id."""

    def __init__(self, options, kept):
        super().__init__(options)
        self.kept = kept

    def back_end(self, trace, y_re, y_im, antennas, replay_of=None):
        if trace.burst_id in self.kept and trace.kept is None:
            trace.kept = self.kept[trace.burst_id]
        return super().back_end(trace, y_re, y_im, antennas, replay_of)


async def wait_closed(tb, bursts, cycles):
    """Wait until `bursts` bursts have sent a record with the last flag, which their abort record also carries."""
    closed = set()
    for _ in range(cycles // 500):
        closed = {r.header["burst_id"] for r in tb.decoder.records if r.header["last"]}
        if len(closed) >= bursts or tb.watchdog.failed:
            return closed
        await ClockCycles(tb.dut.clk, 500)
    return closed


def compare_with_cuts(tb, kept):
    """Compare every record with the model run over the whole stream, with the cuts the abort records name."""
    re, im = tb.stream.samples()
    options = receiver.Options(num_antennas=tb.num_antennas, track_loop=tb.track_loop)
    run = CutReceiver(options, kept).run_stream(re, im, tb.stream.activations)
    board = Scoreboard(tb.log, hard_decisions=False)
    board.set_model(run)
    for record in tb.decoder.records:
        board.check_model(record)
    ok = board.finish()
    tb.log.info("%d records compared with the model cut at %s", board.model_checked, kept)
    assert ok, f"{len(board.errors)} differences from the model, first: {board.errors[0]}"
    return board.model_checked


@cocotb.test()
async def ring_overrun_block(dut):
    """Output held past the input ring's reach while block-mode live passes wait behind held records."""
    case = os.environ.get("HM_OVERRUN_CASE", "replay")
    tb = await replay.bench(dut, seed=532 if case == "replay" else 534, watchdog_cycles=400_000)
    tb.bit_exact = False
    tb.scoreboard = DeferredScoreboard(tb.log)
    cfg = replay.block_config(7, 16, 0x1, 30, 0x64)
    assert 3 * store.burst_samples(cfg) <= store.STORE_DEPTH[tb.num_antennas], "three bursts do not fit the store"
    period = replay.period_clocks(cfg)
    coverage = RING_DEPTH * cfg["sample_period"]
    await hm_regs.write(tb, "REPLAY_TIMEOUT", 0)

    if case == "replay":
        # Three stored bursts: A replays while B's live pass runs, and C follows B
        await replay.configure(tb, cfg)
        stream, offset = replay.queue(tb, cfg, [replay.scenario(cfg, tb) for _ in range(3)],
                                      lead=tracking.lead_vectors(cfg), gap=200)
        starts = [offset + placed.start for placed in stream.bursts]
        total = 3 * cfg["num_symbols"]

        # Hold the output from B's fourth data symbol on, with A's replay records in the buffer
        await replay.wait_vector(tb, replay.last_useful_vector(cfg, starts[1], 3))
        held_from = tb.taps.clock
        replay.hold_output(tb)
    else:
        # A successive burst A whose last three records hold every live credit, then stored bursts B and C
        cfg_a = dict(cfg, block_mode=0, num_symbols=8, tag=0x65)
        await replay.configure(tb, cfg_a)
        stream_a, offset_a = replay.queue(tb, cfg_a, [replay.scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)
        while len(tb.decoder.records) < cfg_a["num_symbols"] - 3:
            await ClockCycles(dut.clk, 8)
        held_from = tb.taps.clock
        replay.hold_output(tb)
        await replay.configure_after(tb, cfg, stream_a, offset_a)
        stream, offset = replay.queue(tb, cfg, [replay.scenario(cfg, tb) for _ in range(2)], lead=60, gap=200)
        starts = [offset + placed.start for placed in stream.bursts]
        total = cfg_a["num_symbols"] + 2 * cfg["num_symbols"]
    tb.idle_allowed = True
    tb.log.info("%s: output held from clock %d with %d records out", case, held_from, len(tb.decoder.records))

    # Release the output after the last burst's last sample, longer after the hold began than the ring covers
    await replay.wait_vector(tb, replay.last_useful_vector(cfg, starts[-1], cfg["num_symbols"] - 1))
    await ClockCycles(dut.clk, 2000)
    held = tb.taps.clock - held_from
    tb.log.info("%s: output held %d clocks, %d replay frames taken by then; the ring covers %d clocks",
                case, held, len(tb.probe.takes), coverage)
    assert held > coverage, f"output held {held} clocks, not longer than the ring covers"
    tb.set_backpressure("none")
    tb.idle_allowed = False
    await tb.drain_inputs()
    closed = await wait_closed(tb, 3, 6 * cfg["num_symbols"] * period + 100_000)
    await ClockCycles(dut.clk, 20_000)
    tb.log.info("%s: bursts %s closed, %d records", case, sorted(closed), len(tb.decoder.records))
    tb.assert_clean(allow_missing=True)
    replay.check_delivery(tb)

    # Take each cut from its abort record
    aborts = {r.header["burst_id"]: r.header for r in tb.decoder.records if r.header["abort"]}
    kept = {b: 0 if h["none_valid"] else h["symbol"] + 1 for b, h in aborts.items()}
    tb.log.info("%s: %d records, abort records (burst, last valid, none valid) %s", case, len(tb.decoder.records),
                [(b, h["symbol"], h["none_valid"]) for b, h in aborts.items()])
    compared = compare_with_cuts(tb, kept)
    assert compared == len(tb.decoder.records), f"{compared} of {len(tb.decoder.records)} records compared with the model"

    # Check counters, interrupt and the last closed burst against the cuts
    symbols = {0: total - 2 * cfg["num_symbols"], 1: cfg["num_symbols"], 2: cfg["num_symbols"]}
    values = await replay.check_counters(tb, CNT_BURSTS=3, CNT_MISSING_LOCKS=0, CNT_ABORTS=len(aborts),
                                         CNT_DROPPED_SYMBOLS=sum(symbols[b] - k for b, k in kept.items()),
                                         CNT_REPLAY_TIMEOUTS=0)
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("%s: IRQ_STATUS 0x%03x, %d overflows", case, status, values["CNT_OVERFLOWS"])
    if aborts:
        assert values["CNT_OVERFLOWS"] >= 1 and status & IRQ_OVERFLOW, "a burst was cut without an overflow count and interrupt"
    else:
        assert values["CNT_OVERFLOWS"] == 0 and not status & IRQ_OVERFLOW, "an overflow was counted but no burst was cut"
        tb.log.info("%s: no overrun, every record equals the uncut model", case)
    closed = tb.decoder.records[-1].header["burst_id"]
    await replay.check_last_burst(tb, kept.get(closed, symbols[closed]), CAUSE_OVERFLOW if closed in aborts else 0, 0)
