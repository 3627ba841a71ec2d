"""Mid-symbol drop and preemption tests of hm_top."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

from drop_tests import Shot, drop_bench, drop_config, finish, single_drop
from hm_model import airif, receiver, replay, stimulus
from hm_reconfig import kept_symbols, symbol_end
from hm_replay_env import ReplayProbe, find_replay
from reconfig_tests import bench, full_load_config, irq_mask, validate, BUILD
from stall_tests import DROP_DELAY, TIME_MASK, PortWatch

# Full-scale samples that take an antenna past the reset CLIP_LIMIT of 8, wherever a period boundary falls in them
CLIP_LIMIT_RESET = 8
CLIP_RUN = 20

# hm_acq ports, and the fields of hm_desc_t and hm_cut_t from the most significant bit down
ACQ_PORTS = ("req_valid_i", "req_ready_o", "cut_valid_i", "cut_i", "beat_valid_o", "desc_valid_o", "desc_o")
DESC_FIELDS = (("replay", 1), ("burst_id", 8), ("slot", 2), ("kind", 2), ("symbol", 10), ("last_symbol", 1),
               ("emit", 1), ("aborted", 1), ("fallback", 1))
CUT_FIELDS = (("replay", 1), ("burst_id", 8), ("last_valid", 10), ("none_valid", 1))
KIND_DATA = 2

# The input ring's first beat leaves 3 clocks after the request is taken, 2 clocks after its read
READ_TO_BEAT = 2

# Block mode needs a free FFT slot in every symbol period (REPLAY_SLOT), so four antennas run at R = 8
BLOCK_PERIOD = 8

# A frame's window ends this many vectors before its symbol
WINDOW_ADVANCE = 4


def fields_from_top(value, width, fields):
    out = {}
    shift = width
    for name, bits in fields:
        shift -= bits
        out[name] = value >> shift & ((1 << bits) - 1)
    return out


def find_unit(top, ports):
    for child in top:
        try:
            if all(hasattr(child, name) for name in ports):
                return child
        except (AttributeError, TypeError):
            continue
    return None


class FrameRead:
    def __init__(self, clock, desc):
        self.clock = clock
        self.desc = desc
        self.beats = []


class RingProbe:
    """Every frame that the input ring reads, with the clocks of its beats, and every cut that reaches hm_acq."""

    def __init__(self, harness):
        self.harness = harness
        self.acq = find_unit(harness.dut.u_top, ACQ_PORTS)
        assert self.acq is not None, "hm_top has no hm_acq instance"
        self.desc_width = len(self.acq.desc_o)
        self.cut_width = len(self.acq.cut_i)
        self.reads = []
        self.cuts = []

    async def run(self):
        acq = self.acq
        clk = self.harness.dut.clk
        while True:
            await RisingEdge(clk)
            now = self.harness.now()
            if int(acq.desc_valid_o.value):
                self.reads.append(FrameRead(now, fields_from_top(int(acq.desc_o.value), self.desc_width, DESC_FIELDS)))
            if int(acq.beat_valid_o.value) and self.reads:
                self.reads[-1].beats.append(now)
            if int(acq.cut_valid_i.value):
                self.cuts.append((now, fields_from_top(int(acq.cut_i.value), self.cut_width, CUT_FIELDS)))

    def live_cut(self, burst_id):
        return next(((c, cut) for c, cut in self.cuts if cut["burst_id"] == burst_id and not cut["replay"]), (None, None))

    def read_at(self, clock, burst_id):
        """The live frame of `burst_id` whose read was under way at `clock`, and its beats read by then."""
        for read in self.reads:
            desc = read.desc
            if desc["replay"] or desc["burst_id"] != burst_id or not read.beats:
                continue
            if read.beats[0] <= clock <= read.beats[-1]:
                return read, sum(1 for b in read.beats if b <= clock)
        return None, 0

    def first_read(self, burst_id):
        return next((r for r in self.reads if not r.desc["replay"] and r.desc["burst_id"] == burst_id), None)


class CancelProbe:
    """Every frame that the transform cancels at its output, with the clock of its first output position."""

    def __init__(self, harness):
        self.harness = harness
        self.cancel = find_unit(harness.dut.u_top.u_fft, ("cancel_o", "start_desc_i"))
        self.cancelled = []

    async def run(self):
        if self.cancel is None:
            self.harness.tb.log.warning("hm_fft has no output cancel, so no frame is cancelled")
            return
        self.desc_width = len(self.cancel.start_desc_i)
        clk = self.harness.dut.clk
        while True:
            await RisingEdge(clk)
            if int(self.cancel.cancel_o.value):
                desc = fields_from_top(int(self.cancel.start_desc_i.value), self.desc_width, DESC_FIELDS)
                self.cancelled.append((self.harness.now(), desc))

    def find(self, burst_id, symbol):
        return next((c for c, d in self.cancelled if d["burst_id"] == burst_id and d["kind"] == KIND_DATA
                     and d["symbol"] == symbol), None)


def first_bin_lead(cfg):
    """Clocks from a cut to the first bin of a frame in its last vector, n + 6 floor((n - 1)/2) + 17 (FFT section,
    Cancelled frames). The transform cancels the frame two clocks before that bin."""
    n = cfg["fft_log2"]
    return n + 6 * ((n - 1) // 2) + 17


# Drops inside a data symbol


def window_end(start, cfg, symbol):
    """Last vector that the frame of data symbol `symbol` reads, HmWindowAdvance (4) before the symbol's end."""
    return symbol_end(start, cfg, symbol) - WINDOW_ADVANCE


async def drop_in_symbol(dut, seed, cfg, place, label, antenna, symbol, late=True):
    """One antenna leaves at the vector that `place` gives, near the frame of data symbol `symbol`.

    The first record whose frame reads the drop vector, and every later
    one, carry the drop flag. Every record is equal to the model and
    decodes without a bit error, and a stored burst replays every frame.
    """
    healthy = tuple(a for a in airif.antennas(cfg) if a != antenna)
    clip_limit = 0 if late else CLIP_LIMIT_RESET
    tb, h, watch = await drop_bench(dut, seed=seed, cfg=cfg, healthy=healthy, clip_limit=clip_limit)
    probe = None
    if cfg["block_mode"]:
        handle = find_replay(dut.u_top)
        assert handle is not None, "hm_top has no hm_replay instance"
        probe = ReplayProbe(dut, handle)
        cocotb.start_soon(probe.run())

    # Place the drop, and flag from the first frame that reads it
    where = lambda s: place(s, cfg, symbol)
    if late:
        shot = Shot(h, cfg, late={antenna: where}, label=label)
        vector = where(shot.start)
    else:
        shot = Shot(h, cfg, clips=[(antenna, where, CLIP_RUN)], label=label)
        vector = where(shot.start) + CLIP_LIMIT_RESET
    flagged = symbol if vector <= window_end(shot.start, cfg, symbol) else symbol + 1
    shot.item.ant_drop = (flagged,)
    tb.log.info("%s: drop vector %d, %+d from the last vector of the frame of data symbol %d, records flagged from "
                "symbol %d", label, vector, vector - window_end(shot.start, cfg, symbol), symbol, flagged)
    clocks = 60_000 if cfg["fft_log2"] < 10 else 200_000
    await single_drop(h, watch, shot, 1 << antenna, clocks=clocks)

    # Check that the frame of the symbol was requested on the other side of the drop from its last vector, where
    # a set taken at the request would differ, so the case was reached
    first = shot.chunk + receiver.frame_first(shot.start, cfg, symbol + 2)
    taken = next((clock for clock, time in watch.requests if time == first & TIME_MASK), None)
    effect = watch.arrival_clock(shot.vector(vector))
    if taken is None or effect is None:
        h.board.error(f"{label}: no request seen for the frame of data symbol {symbol}, or the drop vector never arrived")
    else:
        early = taken < effect + DROP_DELAY
        tb.log.info("%s: frame of data symbol %d requested %+d clocks from the drop taking effect", label, symbol,
                    taken - effect - DROP_DELAY)
        if early != (flagged == symbol):
            h.board.error(f"{label}: the frame of data symbol {symbol} was requested {'before' if early else 'after'} "
                          f"the drop, so its set at the request equals the one at its last sample and the case was "
                          f"not reached")
    tb.log.info("%s: records (symbol, ant_drop, fallback) %s", label,
                [(r.header["symbol"], r.header["ant_drop"], r.header["fallback"]) for r in shot.item.records])

    # Check that a block-mode burst was stored and replayed whole
    if probe is not None:
        frames = 2 + cfg["num_symbols"]
        tb.log.info("block mode: fallback %s, %d replay frames taken, %d aborts", shot.item.fallback, len(probe.takes),
                    len(probe.aborts))
        if shot.item.fallback != 0:
            h.board.error(f"the block-mode burst fell back to successive mode (fallback {shot.item.fallback})")
        if len(probe.takes) != frames or probe.aborts:
            h.board.error(f"{len(probe.takes)} replay frames taken and {len(probe.aborts)} aborts, expected {frames} and none")
    finish(h, watch)


def inside_window(start, cfg, symbol):
    """Vector three quarters into the frame, after the request of a frame that is on time at any load."""
    return window_end(start, cfg, symbol) - airif.fft_size(cfg) // 4


def second_last_vector(start, cfg, symbol):
    return window_end(start, cfg, symbol) - 1


def last_vector(start, cfg, symbol):
    return window_end(start, cfg, symbol)


def after_window(start, cfg, symbol):
    return window_end(start, cfg, symbol) + 1


def clip_in_window(start, cfg, symbol):
    """First clipped vector of a run whose ninth sample lands in the middle of the frame."""
    return inside_window(start, cfg, symbol) - CLIP_LIMIT_RESET


# Data symbols of a full-load burst at N = 128 and at N = 2048 whose frames are on time, past the backlog of
# acquisition (Latency section), so that they are requested before a drop inside them
ON_TIME_128 = 28
ON_TIME_2048 = 16


def successive_128(tag):
    return drop_config(7, 8, tag, num_symbols=ON_TIME_128 + 2)


def block_128(tag):
    return drop_config(7, 8, tag, num_symbols=6, block_mode=1, sample_period=BLOCK_PERIOD)


def successive_2048(tag):
    return drop_config(11, 128, tag, num_symbols=ON_TIME_2048 + 2)


def block_2048(tag):
    """Two antennas at R = 4 and two data symbols, the only block-mode geometry at N = 2048 that the store holds.

    The drop goes into data symbol 0, because STATUS shows it only while
    the burst is active, which ends soon after a drop in the last symbol.
    """
    return drop_config(11, 128, tag, num_symbols=2, ant_mask=0x3, block_mode=1)


@cocotb.test()
async def late_mid_symbol(dut):
    """Antenna 2 goes late inside the frame of an on-time data symbol, N = 128, CP = 8, four antennas at full load."""
    await drop_in_symbol(dut, 101, successive_128(0x81), inside_window, "antenna 2 late inside data symbol 28", 2,
                         ON_TIME_128)


@cocotb.test()
async def late_last_vectors(dut):
    """Antenna 2 goes late at the second-last vector of the frame of an on-time data symbol, N = 128, full load."""
    await drop_in_symbol(dut, 102, successive_128(0x82), second_last_vector,
                         "antenna 2 late at the second-last vector of data symbol 28", 2, ON_TIME_128)


@cocotb.test()
async def late_after_window(dut):
    """Antenna 2 goes late just after the frame of data symbol 3, which keeps it although it is requested after the drop."""
    cfg = drop_config(7, 8, 0x8A, num_symbols=8)
    await drop_in_symbol(dut, 110, cfg, after_window, "antenna 2 late just after the frame of data symbol 3", 2, 3)


@cocotb.test()
async def late_mid_symbol_block(dut):
    """Antenna 1 goes late inside the frame of data symbol 3 of a stored burst; the replay combines the same set."""
    await drop_in_symbol(dut, 103, block_128(0x83), inside_window, "antenna 1 late inside data symbol 3, block mode", 1, 3)


@cocotb.test()
async def late_last_vector_block(dut):
    """Antenna 1 goes late at the last vector of the frame of data symbol 3 of a stored burst, N = 128."""
    await drop_in_symbol(dut, 104, block_128(0x84), last_vector, "antenna 1 late at the last vector of data symbol 3, block mode",
                         1, 3)


@cocotb.test()
async def clip_mid_symbol(dut):
    """Antenna 0 crosses CLIP_LIMIT inside the frame of an on-time data symbol, N = 128, CP = 8, full load."""
    await drop_in_symbol(dut, 105, successive_128(0x85), clip_in_window, "antenna 0 clipped inside data symbol 28", 0,
                         ON_TIME_128, late=False)


@cocotb.test()
async def late_mid_symbol_2048(dut):
    """Antenna 2 goes late inside the frame of an on-time data symbol, N = 2048, CP = 128, full load."""
    await drop_in_symbol(dut, 106, successive_2048(0x86), inside_window, "antenna 2 late inside data symbol 16, N = 2048",
                         2, ON_TIME_2048)


@cocotb.test()
async def late_last_vectors_2048(dut):
    """Antenna 2 goes late at the second-last vector of the frame of an on-time data symbol, N = 2048, full load."""
    await drop_in_symbol(dut, 107, successive_2048(0x87), second_last_vector,
                         "antenna 2 late at the second-last vector of data symbol 16, N = 2048", 2, ON_TIME_2048)


@cocotb.test()
async def late_mid_symbol_2048_block(dut):
    """Antenna 1 goes late inside the frame of data symbol 0 of a stored burst, N = 2048, two antennas."""
    await drop_in_symbol(dut, 108, block_2048(0x88), inside_window, "antenna 1 late inside data symbol 0, N = 2048, block mode",
                         1, 0)


@cocotb.test()
async def late_last_vectors_2048_block(dut):
    """Antenna 1 goes late at the second-last vector of the frame of data symbol 0 of a stored burst, N = 2048."""
    await drop_in_symbol(dut, 109, block_2048(0x89), second_last_vector,
                         "antenna 1 late at the second-last vector of data symbol 0, N = 2048, block mode", 1, 0)


# Preemption of a stored live pass or a fallback burst


def preempt_config(tag, symbols, period=BLOCK_PERIOD):
    cfg = full_load_config(7, 8, tag=tag, num_symbols=symbols, occ_half=52, pairs=4, modulation=airif.QAM16,
                           block_mode=1, sample_period=period)
    reason = validate(cfg, BUILD)
    assert reason == 0, f"set 0x{tag:02x} breaks validator rule {reason}"
    return cfg


async def preempt(dut, seed, cfg, stored_ahead, symbol, lead, window, label, hold=0):
    """A burst that starts `lead` vectors before the frame of data symbol `symbol` of a block-mode burst and cuts it.

    The ring must be reading a vector of that frame in `window` in the
    clock after the cut. A `hold` of a few clocks on every source after the
    new burst's acquisition input moves the old frame's read later against
    the cut.

    With `stored_ahead`, a stored burst of the same set fills the store
    first, so the cut burst runs in successive mode with the fallback
    flag. Otherwise the cut burst is stored and the cut lands in its live
    pass. Either way the new burst finds the store too full and falls back,
    so the latency bound applies to it.
    """
    tb, h = await bench(dut, seed=seed)
    await h.start(cfg)
    h.start_model()
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    watch = PortWatch(h, 0, airif.antennas(cfg))
    cocotb.start_soon(watch.run())
    ring = RingProbe(h)
    cocotb.start_soon(ring.run())
    cancels = CancelProbe(h)
    cocotb.start_soon(cancels.run())
    n_fft = airif.fft_size(cfg)
    n_act = len(airif.antennas(cfg))
    period = cfg["sample_period"]

    # Join the bursts, the new one placed so that its cut lands at the chosen beat of the old frame
    parts = [h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)] if stored_ahead else []
    old = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)
    new = h.burst_chunk([cfg], lead=0, tail=200)
    old_start = old.bursts[0].start
    junction = receiver.frame_first(old_start, cfg, symbol + 2) - lead
    assert junction > symbol_end(old_start, cfg, 0), f"the new burst at vector {junction} leaves no symbol of the old one"
    re = [np.concatenate([x[:junction], y]) for x, y in zip(old.re, new.re)]
    im = [np.concatenate([x[:junction], y]) for x, y in zip(old.im, new.im)]
    bursts = [old.bursts[0], stimulus.PlacedBurst(new.bursts[0].burst, new.bursts[0].scenario, junction)]
    if stored_ahead:
        ahead = parts[0]
        offset = ahead.length
        re = [np.concatenate([x, y]) for x, y in zip(ahead.re, re)]
        im = [np.concatenate([x, y]) for x, y in zip(ahead.im, im)]
        bursts = [ahead.bursts[0]] + [stimulus.PlacedBurst(b.burst, b.scenario, b.start + offset) for b in bursts]
    stream = stimulus.Stream(re, im, bursts)
    holds = {a: [(bursts[-1].start + HOLD_AFTER_START, hold)] for a in airif.antennas(cfg)} if hold else None
    chunk = h.send_stream(stream, period, holds=holds)
    items = h.plan(stream, chunk)
    for item in items:
        item.slot = h.slot
        item.ant_drop = ()
    cut_item, new_item = items[-2], items[-1]
    cut_item.kept = kept_symbols(cut_item.start, cfg, new_item.start)
    tb.log.info("%s: new burst at chunk vector %d, %d vectors before the frame of data symbol %d, the cut burst keeps "
                "%d of %d symbols", label, new_item.start - chunk, lead, symbol, cut_item.kept, cfg["num_symbols"])

    # Wait for every live record and every replay
    await h.drain()
    if not await h.wait_complete(items, 300_000):
        h.board.error(f"{label}: the bursts did not finish")
    h.model_chunk(stream, cfg, items)
    for item in items:
        tb.log.info("%s: burst %s fallback %s, records %s", label, item.burst_id, item.fallback,
                    [(r.header["symbol"], r.header["abort"]) for r in item.records])

    # Check where the cut landed, from the beats out by the cut and the reads in flight behind them
    cut_clock, cut = ring.live_cut(cut_item.burst_id)
    read, beats = ring.read_at(cut_clock, cut_item.burst_id) if cut_clock is not None else (None, 0)
    frame_beats = n_fft * n_act
    if read is None:
        target = next((r for r in ring.reads if not r.desc["replay"] and r.desc["burst_id"] == cut_item.burst_id
                       and r.desc["kind"] == KIND_DATA and r.desc["symbol"] == symbol and r.beats), None)
        if target is not None and cut_clock is not None:
            tb.log.info("%s: the read of data symbol %d ran from %d to %d clocks after the cut", label, symbol,
                        target.beats[0] - cut_clock, target.beats[-1] - cut_clock)
        h.board.error(f"{label}: no live frame of burst {cut_item.burst_id} was being read at its cut (clock {cut_clock})")
    else:
        desc = read.desc
        issued = beats + READ_TO_BEAT
        vector = issued // n_act
        tb.log.info("%s: cut at clock %d names symbol %d (none valid %d), %d of %d beats of data symbol %d out and vector "
                    "%d read in the next clock, the read gave %d beats, the last %d clocks after the cut", label, cut_clock,
                    cut["last_valid"], cut["none_valid"], beats, frame_beats, desc["symbol"], vector, len(read.beats),
                    read.beats[-1] - cut_clock)
        if desc["kind"] != KIND_DATA or desc["symbol"] != symbol or vector not in window:
            h.board.error(f"{label}: vector {vector} of data symbol {desc['symbol']} (kind {desc['kind']}) was read after "
                          f"the cut, not one of vectors {window.start} to {window.stop - 1} of data symbol {symbol}, so "
                          f"the case was not reached")

        # Check that the ring stops a frame beyond the cut at the read after it, unless that read is in its last
        # vector, when the transform cancels the frame instead
        elif desc["symbol"] > cut["last_valid"] or cut["none_valid"]:
            cancelled = cancels.find(cut_item.burst_id, desc["symbol"])
            if vector >= n_fft - 1 and len(read.beats) != frame_beats:
                h.board.error(f"{label}: the frame in its last vector at the cut was stopped after {len(read.beats)} beats")
            elif vector >= n_fft - 1 and (cancelled is None or cancelled - cut_clock > first_bin_lead(cfg)):
                h.board.error(f"{label}: the frame in its last vector at the cut was not cancelled within "
                              f"{first_bin_lead(cfg)} clocks of the cut (cancel at {cancelled}, cut at {cut_clock})")
            elif vector >= n_fft - 1:
                tb.log.info("%s: the transform cancelled the frame %d clocks after the cut", label,
                            cancelled - cut_clock)
            elif vector < n_fft - 1 and (len(read.beats) != issued + 1 or read.beats[-1] > cut_clock + 1 + READ_TO_BEAT):
                h.board.error(f"{label}: the frame beyond the cut gave {len(read.beats)} of {frame_beats} beats, the last "
                              f"{read.beats[-1] - cut_clock} clocks after the cut, instead of {issued + 1} beats ending "
                              f"{1 + READ_TO_BEAT} clocks after it")
    wanted = [0, 1, 1] if stored_ahead else [0, 1]
    seen = [item.fallback for item in items]
    if seen != wanted:
        h.board.error(f"{label}: fallback flags {seen}, expected {wanted}")
    ces1 = ring.first_read(new_item.burst_id)
    if ces1 is not None and cut_clock is not None:
        tb.log.info("%s: the new burst's CES1 read starts %d clocks after the cut", label, ces1.clock - cut_clock)

    # Check counters and interrupts
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += len(items)
    h.expected["CNT_ABORTS"] += 1
    h.expected["CNT_DROPPED_SYMBOLS"] += cfg["num_symbols"] - cut_item.kept
    await h.check_counters(label)
    await h.check_last_burst(new_item, label)
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT", "FALLBACK"), label)
    watch.check()
    h.finish()
    tb.log.info("%s: worst latency %s", label, h.board.worst)


# Vectors from the new burst's first sample to the first vector of the old frame that place the cut at its first
# or last beats, measured at N = 128 and CP = 8 with four antennas at R = 8
LEAD_AT_START = 273
LEAD_AT_END = 210

# A shift of the new burst by one vector moves its cut by R beats of the old frame's read, so at R = 8 the cut
# reaches every other vector of the frame only. To reach the last two vectors, every source holds for a few clocks
# at a vector after the new burst's acquisition input and before the old frame's request (measured), which delays
# the read and not the cut.
HOLD_AFTER_START = 272
LAST_VECTOR_HOLD = 4
SECOND_LAST_HOLD = 7

# Data symbols of a burst that fills the store at N = 128 with four antennas, and of one that fits only once
FILLING_SYMBOLS = 30
HALF_STORE_SYMBOLS = 16


def start_vectors(cfg):
    return range(3)


def last_vector_only(cfg):
    return range(airif.fft_size(cfg) - 1, airif.fft_size(cfg))


def second_last_vector_only(cfg):
    return range(airif.fft_size(cfg) - 2, airif.fft_size(cfg) - 1)


@cocotb.test()
async def preempt_fallback_at_frame_start(dut):
    """A burst cuts a fallback burst at the start of the frame of its data symbol 3, N = 128, CP = 8, four antennas."""
    cfg = preempt_config(0x90, FILLING_SYMBOLS)
    assert replay.burst_samples(cfg) <= replay.STORE_DEPTH[4] < 2 * replay.burst_samples(cfg)
    await preempt(dut, 111, cfg, True, 3, LEAD_AT_START, start_vectors(cfg), "fallback burst cut at a frame start")


@cocotb.test()
async def preempt_stored_at_frame_start(dut):
    """A burst cuts a stored burst's live pass at the start of the frame of its data symbol 4."""
    cfg = preempt_config(0x91, HALF_STORE_SYMBOLS)
    await preempt(dut, 112, cfg, False, 4, LEAD_AT_START, start_vectors(cfg), "stored live pass cut at a frame start")


@cocotb.test()
async def preempt_stored_in_last_vector(dut):
    """A burst cuts a stored burst's live pass in the last vector of the frame of its data symbol 4."""
    cfg = preempt_config(0x92, HALF_STORE_SYMBOLS)
    await preempt(dut, 113, cfg, False, 4, LEAD_AT_END, last_vector_only(cfg), "stored live pass cut in a frame's last vector",
                  hold=LAST_VECTOR_HOLD)


@cocotb.test()
async def preempt_stored_in_second_last_vector(dut):
    """A burst cuts a stored burst's live pass in the second-last vector of the frame of its data symbol 4."""
    cfg = preempt_config(0x93, HALF_STORE_SYMBOLS)
    await preempt(dut, 114, cfg, False, 4, LEAD_AT_END, second_last_vector_only(cfg),
                  "stored live pass cut in a frame's second-last vector", hold=SECOND_LAST_HOLD)


# Preemption of a successive burst while the output holds its last valid records


class OutputGate:
    """LLR output that holds while `hold` is set and closes again after the record named in `close_after`."""

    def __init__(self, harness):
        tb = harness.tb
        self.harness = harness
        self.dut = tb.dut
        self.hold = False
        self.close_after = None
        self.ended = {}
        tb.sink.set_pause_generator(self._pauses())
        cocotb.start_soon(self._watch())

    def _pauses(self):
        while True:
            yield self.hold

    async def _watch(self):
        dut = self.dut
        current = None
        while True:
            await RisingEdge(dut.clk)
            if not (int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value)):
                continue
            if int(dut.m_llr_tuser.value):
                word = int(dut.m_llr_tdata.value)
                current = (word & 0xFF, (word >> 8) & 0x3FF)
            if int(dut.m_llr_tlast.value) and current is not None:
                self.ended[current] = self.harness.now()
                if self.close_after == current:
                    self.hold = True
                    self.close_after = None


# Vectors from the end of the last valid symbol of the cut burst to the new burst's first sample
JUNCTION_AFTER = 20


async def preempt_held(dut, seed, cfg, valid, release, label, reopen=100):
    """A burst that starts just after data symbol `valid` of a successive burst cuts it while the records of
    symbols `valid` - 1 and `valid` wait at a held output.

    The output holds from the read of data frame `valid` on. `release`
    clocks after that read it lets the record of symbol `valid` - 2 leave,
    whose credit starts data frame `valid` + 1 late, so that the new
    burst's cut lands in that frame's last vector while the other two live
    credits are held. The output opens again `reopen` clocks after the cut.
    The frame beyond the cut must not hold up the new burst: every data
    symbol of the new burst meets 2(N + CP)R + 600, and every record equals
    the model.
    """
    tb, h = await bench(dut, seed=seed)
    await h.start(cfg)
    h.start_model()
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    watch = PortWatch(h, 0, airif.antennas(cfg))
    cocotb.start_soon(watch.run())
    ring = RingProbe(h)
    cocotb.start_soon(ring.run())
    gate = OutputGate(h)
    cancels = CancelProbe(h)
    cocotb.start_soon(cancels.run())
    sched = dut.u_top.u_fft.u_sched
    n_fft = airif.fft_size(cfg)
    n_act = len(airif.antennas(cfg))
    period = cfg["sample_period"]

    # Join the bursts just after the last valid symbol of the old one
    old = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)
    new = h.burst_chunk([cfg], lead=0, tail=200)
    old_start = old.bursts[0].start
    junction = symbol_end(old_start, cfg, valid) + JUNCTION_AFTER
    re = [np.concatenate([x[:junction], y]) for x, y in zip(old.re, new.re)]
    im = [np.concatenate([x[:junction], y]) for x, y in zip(old.im, new.im)]
    bursts = [old.bursts[0], stimulus.PlacedBurst(new.bursts[0].burst, new.bursts[0].scenario, junction)]
    stream = stimulus.Stream(re, im, bursts)
    chunk = h.send_stream(stream, period)
    items = h.plan(stream, chunk)
    for item in items:
        item.slot = h.slot
        item.ant_drop = ()
    cut_item, new_item = items
    cut_item.kept = kept_symbols(cut_item.start, cfg, new_item.start)
    # The held records of the cut burst are late by design
    cut_item.latency_checked = False
    assert cut_item.kept == valid + 1, f"the new burst leaves {cut_item.kept} symbols, not {valid + 1}"

    # Hold the output, let one record through and open it after the cut
    seen = {}

    async def steer():
        while True:
            await RisingEdge(dut.clk)
            reads = [r for r in ring.reads if not r.desc["replay"] and r.desc["kind"] == KIND_DATA
                     and r.desc["symbol"] == valid]
            if reads:
                break
        seen["old"] = reads[0].desc["burst_id"]
        seen["hold"] = reads[0].clock
        gate.hold = True
        await ClockCycles(dut.clk, release)
        gate.close_after = (seen["old"], valid - 2)
        gate.hold = False
        while True:
            await RisingEdge(dut.clk)
            if ring.live_cut(seen["old"])[0] is not None:
                break
        seen["held"] = int(sched.live_held_q.value)
        await ClockCycles(dut.clk, reopen)
        gate.close_after = None
        gate.hold = False

    cocotb.start_soon(steer())
    tb.log.info("%s: new burst at chunk vector %d, %d vectors after data symbol %d of the cut burst, which keeps %d "
                "of %d symbols", label, new_item.start - chunk, JUNCTION_AFTER, valid, cut_item.kept, cfg["num_symbols"])

    # Wait for every record
    await h.drain()
    if not await h.wait_complete(items, 300_000):
        h.board.error(f"{label}: the bursts did not finish")
    h.model_chunk(stream, cfg, items)
    for item in items:
        tb.log.info("%s: burst %s records %s", label, item.burst_id,
                    [(r.header["symbol"], r.header["abort"]) for r in item.records])

    # Check that the cut landed in the last vector of the frame after the last valid symbol
    cut_clock, cut = ring.live_cut(cut_item.burst_id)
    read, beats = ring.read_at(cut_clock, cut_item.burst_id) if cut_clock is not None else (None, 0)
    vector = (beats + READ_TO_BEAT) // n_act
    hold = seen.get("hold")
    frame = next((r for r in ring.reads if not r.desc["replay"] and r.desc["burst_id"] == cut_item.burst_id
                  and r.desc["kind"] == KIND_DATA and r.desc["symbol"] == valid + 1), None)
    base = hold or 0
    tb.log.info("%s: output held at clock %s, cut at %s; data reads (symbol, first beat, last beat) %s; records "
                "(symbol, last beat) %s", label, hold, None if cut_clock is None else cut_clock - base,
                [(r.desc["symbol"], r.beats[0] - base, r.beats[-1] - base) for r in ring.reads
                 if not r.desc["replay"] and r.desc["burst_id"] == cut_item.burst_id and r.desc["kind"] == KIND_DATA
                 and r.beats and r.desc["symbol"] >= valid - 3],
                sorted((symbol, clock - base) for (burst, symbol), clock in gate.ended.items()
                       if burst == cut_item.burst_id and symbol >= valid - 3))
    if cut_clock is None or hold is None or frame is None:
        h.board.error(f"{label}: no cut ({cut_clock}), no held output ({hold}) or no read of data frame {valid + 1} "
                      f"({frame})")
    else:
        tb.log.info("%s: output held from clock %d, data frame %d read from %d to %d, cut at %d (%+d from the read's "
                    "last beat), %d live credits held at the cut", label, hold, valid + 1, frame.beats[0] - hold,
                    frame.beats[-1] - hold, cut_clock - hold, cut_clock - frame.beats[-1], seen.get("held", -1))
        if read is not frame or vector != n_fft - 1:
            h.board.error(f"{label}: the cut read vector {vector} of {'no frame' if read is None else read.desc}, "
                          f"not the last vector of data frame {valid + 1}, so the case was not reached")
        elif len(read.beats) != n_fft * n_act:
            h.board.error(f"{label}: the frame in its last vector at the cut was stopped after {len(read.beats)} beats")
        cancelled = cancels.find(cut_item.burst_id, valid + 1)
        tb.log.info("%s: the transform cancelled data frame %d %s clocks after the cut", label, valid + 1,
                    None if cancelled is None else cancelled - cut_clock)
        if cancelled is None or cancelled - cut_clock > first_bin_lead(cfg):
            h.board.error(f"{label}: data frame {valid + 1} was not cancelled within {first_bin_lead(cfg)} clocks of "
                          f"the cut")
        if seen.get("held") != 3:
            h.board.error(f"{label}: {seen.get('held')} live credits held at the cut, so not every other one was held")
        for symbol in (valid - 1, valid):
            ended = gate.ended.get((cut_item.burst_id, symbol))
            if ended is None or ended < cut_clock:
                h.board.error(f"{label}: the record of symbol {symbol} left before the cut, so it held no credit there")
    ces1 = ring.first_read(new_item.burst_id)
    if ces1 is not None and cut_clock is not None:
        tb.log.info("%s: the new burst's CES1 read starts %d clocks after the cut", label, ces1.clock - cut_clock)

    # Check counters and interrupts
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += len(items)
    h.expected["CNT_ABORTS"] += 1
    h.expected["CNT_DROPPED_SYMBOLS"] += cfg["num_symbols"] - cut_item.kept
    await h.check_counters(label)
    await h.check_last_burst(new_item, label)
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT"), label)
    watch.check()
    h.finish()
    tb.log.info("%s: worst latency %s", label, h.board.worst)


def successive_config(log2, cp, tag, symbols):
    cfg = full_load_config(log2, cp, tag=tag, num_symbols=symbols, occ_half=52 << (log2 - 7), pairs=4,
                           modulation=airif.QAM16)
    reason = validate(cfg, BUILD)
    assert reason == 0, f"set 0x{tag:02x} breaks validator rule {reason}"
    return cfg


# Clocks from the read of data frame `valid` to the release of the record of symbol `valid` - 2 that start data
# frame `valid` + 1 so late that the new burst's cut lands in its last vector (measured)
HELD_VALID = 8
HELD_RELEASE_128 = 1061
HELD_VALID_2048 = 6
HELD_RELEASE_2048 = 17192


@cocotb.test()
async def preempt_held_in_last_vector(dut):
    """A burst cuts a successive burst in the last vector of a data frame while the output holds both other live
    credits, N = 128, CP = 8, four antennas at full load."""
    cfg = successive_config(7, 8, 0x94, 16)
    await preempt_held(dut, 115, cfg, HELD_VALID, HELD_RELEASE_128, "successive burst cut in a frame's last vector "
                       "with both other live credits held")


@cocotb.test()
async def preempt_held_in_last_vector_2048(dut):
    """The same cut at N = 2048, CP = 128, four antennas at full load."""
    cfg = successive_config(11, 128, 0x95, 10)
    await preempt_held(dut, 116, cfg, HELD_VALID_2048, HELD_RELEASE_2048, "successive burst cut in a frame's last "
                       "vector with both other live credits held, N = 2048", reopen=400)
