"""Statistics of bursts cut twice, preemption after a replay abort, and replayed CES frames of a cut burst."""

from bisect import bisect_right

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
from drop_symbol_tests import find_unit
from drop_tests import DATA_FRAME, boundary, drop_bench, drop_config
from hm_model import airif, receiver, stimulus
from hm_monitors import DESC_FIELDS, KIND_CES1, REC_FIELDS, struct_width, unpack
from hm_reconfig import UNKNOWN_CUT, kept_symbols, symbol_end
from hm_replay_env import ReplayProbe, find_replay
from recut_tests import compare_with_model, splice, wait_arrival
from reconfig_tests import CAUSE, irq_mask

CUT_FIELDS = (("replay", 1, False), ("burst_id", 8, False), ("last_valid", 10, False), ("none_valid", 1, False))
EQ_PORTS = ("rec_valid_o", "rec_ready_i", "rec_o", "burst_done_o", "burst_done_id_o", "cut_valid_i", "cut_i")
CHEST_PORTS = ("desc_valid_i", "desc_i", "cut_valid_i", "cut_i", "bank_valid_o", "bank_burst_o", "bank_replay_o", "error_o")
CAUSE_REPLAY_TIMEOUT = 5
CHEST_ERRORS_ADDRESS = 0x138

# Burst b has 20 data symbols, b + 1 starts inside its data symbol 10, and every source stalls
# from the first vector of the frame of data symbol 12 until the burst timeout has cut b there
RECUT_SYMBOLS = 20
FIRST_CUT_FRAME = DATA_FRAME + 12
BURST_TIMEOUT = 2000
STALL_CLOCKS = 3000

# The output closes once this many beats of b's last kept record have left, so that the rest
# of that record (35 beats) fills hm_demap's 10 entries and sits in hm_eq's 48-entry output
# buffer. The abort record then enters the readout at the timeout cut and cannot leave.
READOUT_HOLD_BEATS = 62
EQ_OUTPUT_BUFFER = 48

# Vectors from b + 1's start at which the output opens again, after its lock (about 432 vectors)
REOPEN_AFTER_START = 520


class EqProbe:
    """Records that hm_eq hands to hm_demap, its burst ends and the cuts at its port, by clock."""

    def __init__(self, harness):
        self.harness = harness
        self.eq = find_unit(harness.dut.u_top, EQ_PORTS)
        assert self.eq is not None, "hm_top has no hm_eq instance"
        assert len(self.eq.rec_o) == struct_width(REC_FIELDS), "hm_eq_rec_t differs from the monitor's fields"
        assert len(self.eq.cut_i) == struct_width(CUT_FIELDS), "hm_cut_t differs from the probe's fields"
        self.beats = {}
        self.ended = {}
        self.done = {}
        self.cuts = []

    async def run(self):
        eq = self.eq
        clk = self.harness.dut.clk
        current = None
        while True:
            await RisingEdge(clk)
            now = self.harness.now()
            if int(eq.rec_valid_o.value) and int(eq.rec_ready_i.value):
                beat = unpack(int(eq.rec_o.value), REC_FIELDS)
                if beat["header"]:
                    current = (beat["burst_id"], beat["symbol"], beat["aborted"])
                    self.beats[current] = []
                if current is not None:
                    self.beats[current].append(now)
                    if beat["last"]:
                        self.ended[current] = now
            if int(eq.burst_done_o.value):
                self.done.setdefault(int(eq.burst_done_id_o.value), now)
            if int(eq.cut_valid_i.value):
                self.cuts.append((now, unpack(int(eq.cut_i.value), CUT_FIELDS)))

    def cuts_of(self, burst_id):
        return [(clock, cut) for clock, cut in self.cuts if cut["burst_id"] == burst_id]

    def beats_by(self, key, clock):
        return sum(1 for c in self.beats.get(key, ()) if c <= clock)


class ChestProbe:
    """Frames and cuts at hm_chest's ports, and every bank it takes, by clock."""

    def __init__(self, harness):
        self.harness = harness
        self.chest = find_unit(harness.dut.u_top, CHEST_PORTS)
        assert self.chest is not None, "hm_top has no hm_chest instance"
        assert len(self.chest.desc_i) == struct_width(DESC_FIELDS), "hm_desc_t differs from the monitor's fields"
        self.frames = []
        self.cuts = []
        self.banks = []
        self.errors = []

    async def run(self):
        chest = self.chest
        clk = self.harness.dut.clk
        held = [None, None]
        while True:
            await RisingEdge(clk)
            now = self.harness.now()
            if int(chest.desc_valid_i.value):
                desc = unpack(int(chest.desc_i.value), DESC_FIELDS)
                self.frames.append((now, desc["replay"], desc["burst_id"], desc["kind"]))
            if int(chest.cut_valid_i.value):
                self.cuts.append((now, unpack(int(chest.cut_i.value), CUT_FIELDS)))
            if int(chest.error_o.value):
                self.errors.append(now)
            valid = int(chest.bank_valid_o.value)
            owners = int(chest.bank_burst_o.value)
            replay = int(chest.bank_replay_o.value)
            for bank in range(2):
                owner = (owners >> (8 * bank) & 0xFF, replay >> bank & 1) if valid >> bank & 1 else None
                if owner is not None and owner != held[bank]:
                    self.banks.append((now, bank, *owner))
                held[bank] = owner


class BeatGate:
    """LLR sink that holds while `hold` is set, and closes by itself after a set number of beats of one record."""

    def __init__(self, harness):
        self.harness = harness
        self.hold = False
        self.target = None
        self.closed_at = None
        harness.tb.sink.set_pause_generator(self._pauses())
        cocotb.start_soon(self._watch())

    def _pauses(self):
        while True:
            yield self.hold

    async def _watch(self):
        dut = self.harness.dut
        current = None
        count = 0
        while True:
            await RisingEdge(dut.clk)
            if not (int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value)):
                continue
            if int(dut.m_llr_tuser.value):
                word = int(dut.m_llr_tdata.value)
                current = (word & 0xFF, (word >> 8) & 0x3FF)
                count = 0
            count += 1
            if self.target is not None and current == self.target[:2] and count >= self.target[2]:
                self.hold = True
                self.target = None
                self.closed_at = self.harness.now()


class SourceGate:
    """Pause flags of every source: one sample every `period` clocks, waiting before sample `after` while closed."""

    def __init__(self, tb, period, after):
        self.closed = True
        self.sent = 0
        for a in range(tb.num_antennas):
            tb.sources[a].set_pause_generator(self._pauses(period, after, a == 0))

    def _pauses(self, period, after, counting):
        sent = 0
        while True:
            while sent == after and self.closed:
                yield True
            for _ in range(period - 1):
                yield True
            yield False
            sent += 1
            if counting:
                self.sent = sent


def vectors_by(arrivals, clock):
    """Vectors that had arrived at `clock`."""
    return bisect_right(arrivals, clock)


def model_records(h, stream, cfg, **options):
    antennas = airif.antennas(cfg)
    assert all(h.dc_low[a] == h.dc_high[a] for a in antennas), "the DC state is a range, so the model is not exact"
    settings = receiver.Options(num_antennas=h.tb.num_antennas, dc_state=list(h.dc_low), clip_limit=h.clip_limit, **options)
    return receiver.Receiver(settings).run_stream(stream.re, stream.im, [(0, cfg)])


async def wait_closed(h, item, clocks):
    for _ in range(clocks // 100):
        if item.aborts or item.complete or h.tb.watchdog.failed:
            return True
        await ClockCycles(h.dut.clk, 100)
    return bool(item.aborts)


async def check_statistics(h, item, label, first_keep, first_cause, recut_keep, allowed):
    """LB_RESULT as soon as b closes, from what left the output: its abort record and the records before it.

    The abort record gives the symbols that b delivered. If it names the
    earlier cut, b was cut once, with that cut's cause. If it names the
    preemption's last valid symbol, b was cut twice and the second cut
    gives the cause (Interface, Counters and last burst).
    """
    abort = item.aborts[0]
    delivered = 0 if abort["none_valid"] else abort["symbol"] + 1
    whole = sorted(item.symbols)
    h.log.info("%s: b delivered records of symbols %s and an abort record naming %d (none valid %d)", label, whole,
               abort["symbol"], abort["none_valid"])
    if delivered not in allowed:
        h.board.error(f"{label}: the abort record names symbol {abort['symbol']}, so b delivered {delivered} symbols "
                      f"against {' or '.join(str(k) for k in allowed)} by the rules of the cuts")
        return None
    cuts = 1 if delivered == first_keep else 2
    cause = first_cause if cuts == 1 else CAUSE["preemption"]
    await h.check_last_burst(item, f"{label}, burst b ({cuts} cut{'s' if cuts > 1 else ''} delivered)", cause=cause)
    return delivered, cuts


async def recut_after_timeout(dut, seed, tag, distance, label):
    """Burst b is cut by the burst timeout at data symbol 12, and b + 1, which started inside b's data symbol 10,
    locks while b's records from symbol 9 on wait at a held output (`distance` "waiting"), after b's abort record
    has entered hm_eq's readout ("readout") or after it has left ("left").

    Records that wait in their slots are dropped by the second cut, so the
    waiting case delivers 10 symbols. Once the abort record has left, the
    lock cuts nothing and b delivers 12. With the abort record in the
    readout, its records up to symbol 11 leave as they are (Equalizer
    section, Cuts and abort records). In every case the counters and
    LB_RESULT must describe what left the output.
    """
    cfg = drop_config(7, 8, tag, num_symbols=RECUT_SYMBOLS, ant_mask=0x3)
    tb, h, watch = await drop_bench(dut, seed=seed, cfg=cfg, healthy=(0, 1))
    eq = EqProbe(h)
    cocotb.start_soon(eq.run())
    gate = BeatGate(h)
    await hm_regs.write(tb, "BURST_TIMEOUT", BURST_TIMEOUT)

    # Stall every source from the frame of data symbol 12 until after the timeout
    stream, old_start, junction = splice(h, cfg)
    stop = boundary(old_start, cfg, FIRST_CUT_FRAME)
    holds = {a: [(stop, STALL_CLOCKS)] for a in range(tb.num_antennas)}
    first_keep = kept_symbols(old_start, cfg, stop)
    recut_keep = kept_symbols(old_start, cfg, junction)
    chunk = h.send_stream(stream, cfg["sample_period"], holds=holds)
    old, new = h.plan(stream, chunk, latency_checked=False)
    for item in (old, new):
        item.slot = h.slot
        item.ant_drop = ()
    old.kept = UNKNOWN_CUT

    # Records of b that the preemption would drop hold b + 1's training samples, so only the model checks them
    old.drop_edges = tuple(range(recut_keep, first_keep))
    tb.log.info("%s: b + 1 at chunk vector %d inside data symbol %d of b, the timeout cut keeps %d of %d symbols, "
                "a preemption would keep %d", label, junction, recut_keep, first_keep, RECUT_SYMBOLS, recut_keep)
    assert recut_keep < first_keep < RECUT_SYMBOLS

    # Hold the output from inside b's kept records until after b + 1's lock
    record_beats = len(airif.data_subcarriers(cfg)) + 1
    if distance in ("readout", "waiting"):
        held = (first_keep - 1, READOUT_HOLD_BEATS) if distance == "readout" else (recut_keep - 2, record_beats)
        gate.target = (0, *held)
        await wait_arrival(h, watch, chunk + junction + REOPEN_AFTER_START)
        gate.hold = False
        tb.log.info("%s: output closed at clock %s after %d beats of record %d, open again at clock %d", label,
                    gate.closed_at, held[1], held[0], h.now())

    # Check LB_RESULT as soon as b closes, before b + 1 does
    if not await wait_closed(h, old, 60_000):
        h.board.error(f"{label}: burst b closed without an abort record")
        outcome = None
    else:
        allowed = {"waiting": (recut_keep,), "readout": (first_keep, recut_keep), "left": (first_keep,)}[distance]
        outcome = await check_statistics(h, old, label, first_keep, CAUSE["timeout"], recut_keep, allowed)
    await h.drain()
    if not await h.wait_complete([old, new], 120_000):
        h.board.error(f"{label}: the bursts did not finish")

    # Measure where b's records were when b + 1 locked
    cuts = eq.cuts_of(0)
    n_fft = airif.fft_size(cfg)
    new_requests = [c for c, first in watch.requests if (first - chunk - junction - n_fft) & 0xFFFFFF < 1 << 23]
    lock = cuts[1][0] if len(cuts) > 1 else (new_requests[0] if new_requests else None)
    timeout_cut = cuts[0][0] if cuts else None
    closed = eq.done.get(0)
    last_key = (0, first_keep - 1, 0)
    issued = eq.beats_by(last_key, timeout_cut) if timeout_cut is not None else 0
    dropped_out = [d for d in range(recut_keep, first_keep) if lock is not None and eq.beats_by((0, d, 0), lock)]
    tb.log.info("%s: cuts of b at hm_eq (clock, last valid, replay) %s, b closed at clock %s, b + 1 locked at clock "
                "%s, %d of %d beats of record %d handed to hm_demap at the timeout cut", label,
                [(c, cut["last_valid"], cut["replay"]) for c, cut in cuts], closed, lock, issued, record_beats,
                first_keep - 1)
    if timeout_cut is None or lock is None or closed is None:
        h.board.error(f"{label}: the timeout cut ({timeout_cut}), the lock ({lock}) or b's end ({closed}) was not seen")
    elif distance == "left" and not closed < lock:
        h.board.error(f"{label}: b closed at clock {closed}, not before b + 1 locked at {lock}, so the case was not reached")
    elif distance == "waiting" and (closed < lock or dropped_out):
        h.board.error(f"{label}: b closed at clock {closed} against the lock at {lock}, records of symbols {dropped_out} "
                      f"had reached hm_demap by the lock, so the case was not reached")
    elif distance == "readout" and not (closed > lock and issued >= record_beats - EQ_OUTPUT_BUFFER):
        h.board.error(f"{label}: b closed at clock {closed} against the lock at {lock} with {issued} beats of its last "
                      f"record handed on at the timeout cut, so its abort record was not in the readout at the lock "
                      f"and the case was not reached")

    # Compare the records with the model, which leaves b's records as they were at the lock
    if outcome is not None:
        delivered, cut_count = outcome
        final = {0: vectors_by(watch.arrivals, timeout_cut) - chunk} if cut_count == 1 else None
        run = model_records(h, stream, cfg, cuts={0: (first_keep, receiver.CAUSE_TIMEOUT, stop - 1)},
                            final_vectors=final)
        compare_with_model(h, run, [old, new], label)
        trace = run.bursts[0]
        if trace.kept != delivered:
            h.board.error(f"{label}: the model keeps {trace.kept} symbols of b, the output {delivered}")

        # Check the counters against the cuts that the output shows
        await ClockCycles(dut.clk, 400)
        h.expected["CNT_BURSTS"] += 2
        h.expected["CNT_ABORTS"] += cut_count
        h.expected["CNT_DROPPED_SYMBOLS"] += RECUT_SYMBOLS - delivered
        await h.check_counters(label)
        await h.check_last_burst(new, f"{label}, burst b + 1")
        await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT"), label)
    watch.check()
    h.finish(allow_latency=True)


@cocotb.test()
async def recut_records_waiting(dut):
    """b's records from symbol 9 on wait at a held output when b + 1 locks, so the lock cuts b again to 10 symbols."""
    await recut_after_timeout(dut, 130, 0xB0, "waiting", "preemption with the records waiting")


@cocotb.test()
async def recut_after_abort_left(dut):
    """b's abort record leaves during the stall, so b + 1's lock cuts nothing and b keeps the timeout's 12 symbols."""
    await recut_after_timeout(dut, 131, 0xB1, "left", "preemption after the abort record left")


@cocotb.test()
async def recut_abort_in_readout(dut):
    """b's abort record waits in hm_eq's readout behind a held output when b + 1 locks."""
    await recut_after_timeout(dut, 132, 0xB2, "readout", "preemption with the abort record in the readout")


# Preemption after a replay abort: stored burst b has 3 data symbols, b + 1 starts 30 vectors before the
# end of b's data symbol 1, and every source stalls 40 vectors after b's last sample, inside b + 1's
# training block. The output is held, so b's replay takes data frames 0 and 1 with its two credits and
# times out while b + 1 waits for its samples.
ABORT_SYMBOLS = 3
ABORT_JUNCTION_BEFORE = 30
ABORT_STALL_AFTER = 40
ABORT_STALL_CLOCKS = 5000
ABORT_REPLAY_TIMEOUT = 1500

# hm_demap's FIFO and hm_eq's output buffer, which records issued to the readout fill while the output is held
DOWNSTREAM_BEATS = 10 + EQ_OUTPUT_BUFFER

# Narrowest legal band, filled half with pilots, which makes records of 33 beats, so that a replayed record
# and the abort record fit downstream of the readout
NARROW_HALF = 32
NARROW_PAIRS = 16


def spliced(h, cfg_old, cfg_new, junction_of, new_tail=400, ahead=None):
    """Burst b, and b + 1 starting at the vector `junction_of` gives from b's start, after an optional chunk ahead."""
    n_fft = airif.fft_size(cfg_old)
    old = h.burst_chunk([cfg_old], lead=2 * n_fft + 200, tail=0)
    new = h.burst_chunk([cfg_new], lead=0, tail=new_tail)
    old_start = old.bursts[0].start
    junction = junction_of(old_start)
    re = [np.concatenate([a[:junction], b]) for a, b in zip(old.re, new.re)]
    im = [np.concatenate([a[:junction], b]) for a, b in zip(old.im, new.im)]
    bursts = [old.bursts[0], stimulus.PlacedBurst(new.bursts[0].burst, new.bursts[0].scenario, junction)]
    if ahead is not None:
        offset = ahead.length
        re = [np.concatenate([a, b]) for a, b in zip(ahead.re, re)]
        im = [np.concatenate([a, b]) for a, b in zip(ahead.im, im)]
        bursts = [ahead.bursts[0]] + [stimulus.PlacedBurst(b.burst, b.scenario, b.start + offset) for b in bursts]
        old_start += offset
        junction += offset
    return stimulus.Stream(re, im, bursts), old_start, junction


async def lock_after_replay_abort(dut, seed, cfg, distance, label):
    """Stored burst b's replay times out after data frames 0 and 1, and b + 1, which started inside b's data
    symbol 1, locks while b's record 1 waits in its slot (`distance` "waiting") or after b's abort record has
    entered hm_eq's readout ("readout").

    In the waiting case the lock cuts b again to symbol 0 (Control unit
    section, Burst end and cuts). With the abort record in the readout, b's
    records up to symbol 1 leave as they are (Equalizer section, Cuts and
    abort records). Either way the counters and LB_RESULT must describe
    what left the output.
    """
    tb, h, watch = await drop_bench(dut, seed=seed, cfg=cfg, healthy=(0,))
    eq = EqProbe(h)
    cocotb.start_soon(eq.run())
    handle = find_replay(dut.u_top)
    assert handle is not None, "hm_top has no hm_replay instance"
    probe = ReplayProbe(dut, handle)
    cocotb.start_soon(probe.run())
    gate = BeatGate(h)
    gate.hold = True
    await hm_regs.write(tb, "REPLAY_TIMEOUT", ABORT_REPLAY_TIMEOUT)
    period = cfg["sample_period"]
    record_beats = len(airif.data_subcarriers(cfg)) + 1

    # Join the bursts and stall the sources inside b + 1's training block
    stream, old_start, junction = spliced(h, cfg, cfg, lambda s: symbol_end(s, cfg, 1) - ABORT_JUNCTION_BEFORE + 1)
    last_sample = symbol_end(old_start, cfg, ABORT_SYMBOLS - 1)
    stall = last_sample + 1 + ABORT_STALL_AFTER
    assert stall < junction + 2 * airif.fft_size(cfg), "the stall does not hold b + 1's acquisition"
    holds = {a: [(stall, ABORT_STALL_CLOCKS)] for a in range(tb.num_antennas)}
    chunk = h.send_stream(stream, period, holds=holds)
    old, new = h.plan(stream, chunk, latency_checked=False)
    for item in (old, new):
        item.slot = h.slot
        item.ant_drop = ()
    old.kept = UNKNOWN_CUT
    recut_keep = kept_symbols(old_start, cfg, junction)

    # Records of b that the preemption would drop hold b + 1's training samples, so only the model checks them
    old.drop_edges = tuple(range(recut_keep, ABORT_SYMBOLS))
    tb.log.info("%s: b + 1 at chunk vector %d, %d vectors before the end of b's data symbol 1, sources stall at %d for "
                "%d clocks, the preemption keeps %d of %d symbols, records of %d beats", label, junction,
                ABORT_JUNCTION_BEFORE, stall, ABORT_STALL_CLOCKS, recut_keep, ABORT_SYMBOLS, record_beats)

    # Open the output once b + 1 has locked
    await wait_arrival(h, watch, chunk + junction + REOPEN_AFTER_START)
    gate.hold = False
    tb.log.info("%s: output held until clock %d", label, h.now())

    # Read the abort's kept symbols from the replay takes before it, which the Replay section fixes
    aborts = probe.aborts
    takes = [c for c in probe.takes if aborts and c < aborts[0]]
    abort_keep = max(len(takes) - 2, 0)

    # Check LB_RESULT as soon as b closes, before b + 1 does
    outcome = None
    if not await wait_closed(h, old, 60_000):
        h.board.error(f"{label}: burst b closed without an abort record")
    else:
        allowed = (recut_keep,) if distance == "waiting" else (abort_keep, recut_keep)
        outcome = await check_statistics(h, old, label, abort_keep, CAUSE_REPLAY_TIMEOUT, recut_keep, allowed)
    await h.drain()
    if not await h.wait_complete([old, new], 200_000):
        h.board.error(f"{label}: the bursts did not finish")

    # Measure the order of the abort, the lock and b's end
    cuts = eq.cuts_of(0)
    live_cuts = [c for c, cut in cuts if not cut["replay"]]
    replay_cuts = [c for c, cut in cuts if cut["replay"]]
    closed = eq.done.get(0)
    tb.log.info("%s: replay takes %s, abort at %s (keeps %d), cuts of b at hm_eq (clock, replay, last valid, none "
                "valid) %s, b closed at %s", label, probe.takes, aborts, abort_keep,
                [(c, cut["replay"], cut["last_valid"], cut["none_valid"]) for c, cut in cuts], closed)
    lock = live_cuts[0] if live_cuts else None
    waiting = [d for d in range(recut_keep, abort_keep) if lock is not None and eq.beats_by((0, d, 0), lock)]
    if len(aborts) != 1 or not replay_cuts or lock is None or closed is None or not replay_cuts[0] < lock < closed:
        h.board.error(f"{label}: no replay abort ahead of the lock before b closed (aborts {aborts}, cuts {cuts}, end "
                      f"{closed}), so the case was not reached")
    elif abort_keep <= recut_keep:
        h.board.error(f"{label}: the abort keeps {abort_keep} symbols, not more than the preemption's {recut_keep}, so "
                      f"the case was not reached")
    elif distance == "waiting" and waiting:
        h.board.error(f"{label}: records of symbols {waiting} reached hm_demap before the lock, so the case was not "
                      f"reached")
    elif distance == "readout" and abort_keep * record_beats + 1 > DOWNSTREAM_BEATS:
        h.board.error(f"{label}: {abort_keep} records of {record_beats} beats and the abort record do not fit the "
                      f"{DOWNSTREAM_BEATS} beats after the readout, so the abort record was not in it at the lock")

    # Compare with the model, given the replay decisions of the records, the abort, and the end of b if it came first
    if outcome is not None:
        delivered, cut_count = outcome
        decisions = {k: int(item.fallback == 0) for k, item in enumerate((old, new)) if item.fallback is not None}
        final = {0: vectors_by(watch.arrivals, replay_cuts[0]) - chunk} if cut_count == 1 and replay_cuts else None
        run = model_records(h, stream, cfg, replay_decisions=decisions, replay_aborts={0: abort_keep},
                            final_vectors=final)
        compare_with_model(h, run, [old, new], label)
        trace = run.bursts[0]
        tb.log.info("%s: model keeps %s symbols of b with cause %s, last replayed frame %s", label, trace.kept,
                    trace.cause, trace.replay_last)
        if trace.kept != delivered:
            h.board.error(f"{label}: the model keeps {trace.kept} symbols of b, the output {delivered}")

        # Check the counters: the abort drops the frames it did not take, a second cut the symbols between
        await ClockCycles(dut.clk, 400)
        h.expected["CNT_BURSTS"] += 2
        h.expected["CNT_ABORTS"] += cut_count
        h.expected["CNT_DROPPED_SYMBOLS"] += ABORT_SYMBOLS - delivered
        h.expected["CNT_REPLAY_TIMEOUTS"] += 1
        await h.check_counters(label)
        await h.check_last_burst(new, f"{label}, burst b + 1")
        await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT"), label)
    watch.check()
    h.finish(allow_latency=True)


@cocotb.test()
async def preempt_after_replay_abort(dut):
    """A burst that started inside data symbol 1 of a stored burst locks after that burst's replay timed out
    having taken data frames 0 and 1, and cuts it again to symbol 0."""
    cfg = drop_config(7, 8, 0xB3, num_symbols=ABORT_SYMBOLS, ant_mask=0x1, block_mode=1)
    await lock_after_replay_abort(dut, 133, cfg, "waiting", "preemption after a replay abort")


@cocotb.test()
async def replay_abort_in_readout(dut):
    """The same lock after the replay abort's abort record has entered hm_eq's readout behind short records."""
    cfg = drop_config(7, 8, 0xB6, num_symbols=ABORT_SYMBOLS, ant_mask=0x1, block_mode=1, occ_half=NARROW_HALF,
                      pairs=NARROW_PAIRS)
    await lock_after_replay_abort(dut, 136, cfg, "readout", "preemption with the replay abort record in the readout")


# Replayed CES1 of a burst cut with none valid: stored burst a holds the replay behind a held output,
# then a commit that changes only S to 1, stored burst b with one data symbol and b + 1 starting 20
# vectors before b's last sample. Every source stops 6 vectors before the end of b + 1's training
# block, which holds its acquisition, until b's replayed CES1 is taken, so that b + 1 locks within
# the CES1 frame's flight (about 2,080 clocks at N = 512 with four antennas, the lock about 1,400).
CES_SYMBOLS_AHEAD = 3
CES_SYMBOLS = 1
CES_JUNCTION_BEFORE = 20
CES_STALL_BEFORE_END = 6


def replay_ces_config(tag, symbols):
    return drop_config(9, 32, tag, num_symbols=symbols, sample_period=8, block_mode=1, acq_window=8, occ_half=200,
                       pairs=8)


@cocotb.test()
async def replayed_ces1_after_cut(dut):
    """A replayed CES1 frame of a burst cut with none valid reaches hm_chest after the cut: it takes no bank and
    raises no error, the burst closes with one abort record, and the other bursts estimate exactly."""
    label = "replayed CES1 of a cut burst"
    cfg_ahead = replay_ces_config(0xB5, CES_SYMBOLS_AHEAD)
    cfg = replay_ces_config(0xB4, CES_SYMBOLS)
    tb, h, watch = await drop_bench(dut, seed=134, cfg=cfg_ahead, healthy=(0, 1, 2, 3))
    chest = ChestProbe(h)
    cocotb.start_soon(chest.run())
    handle = find_replay(dut.u_top)
    assert handle is not None, "hm_top has no hm_replay instance"
    probe = ReplayProbe(dut, handle)
    cocotb.start_soon(probe.run())
    gate = BeatGate(h)
    gate.hold = True
    await hm_regs.write(tb, "REPLAY_TIMEOUT", 0)
    n_fft = airif.fft_size(cfg)
    period = cfg["sample_period"]

    # Burst a, then b and b + 1 on the set with one data symbol
    ahead = h.burst_chunk([cfg_ahead], lead=2 * n_fft + 200, tail=600)
    stream, old_start, junction = spliced(h, cfg, cfg, lambda s: symbol_end(s, cfg, 0) - CES_JUNCTION_BEFORE + 1,
                                          ahead=ahead)
    stall = junction + 2 * n_fft - CES_STALL_BEFORE_END
    chunk = h.send_stream(stream, period)
    sources = SourceGate(tb, period, stall)
    first, old, new = h.plan(stream, chunk, latency_checked=False)
    first.slot = h.slot
    for item in (first, old, new):
        item.ant_drop = None
    old.kept = 0
    frames_ahead = 2 + CES_SYMBOLS_AHEAD
    tb.log.info("%s: a with %d symbols, b at chunk vector %d with %d, b + 1 at %d, %d vectors before b's last sample, "
                "sources stop at %d", label, CES_SYMBOLS_AHEAD, old_start, CES_SYMBOLS, junction, CES_JUNCTION_BEFORE,
                stall)

    # Commit the set of b once a's last sample is in
    a_end = ahead.bursts[0].start + symbol_end(0, cfg_ahead, CES_SYMBOLS_AHEAD - 1)
    await wait_arrival(h, watch, chunk + a_end + 1)
    assert await hm_regs.configure(tb, cfg) == 0, "the set of b was rejected"
    switch = vectors_by(watch.arrivals, h.now()) - chunk
    h.active = cfg
    h.slot = await h.active_slot()
    old.slot = new.slot = h.slot
    tb.log.info("%s: set of b applied by chunk vector %d, %d vectors before b", label, switch, old_start - switch)
    assert switch < old_start - n_fft, "the set of b applied too late"

    # Wait for the stall, open the output, and let the sources go on once b's replayed CES1 is taken
    while sources.sent < stall and not tb.watchdog.failed:
        await ClockCycles(dut.clk, 64)
    tb.log.info("%s: sources stopped at clock %d with %d replay frames taken", label, h.now(), len(probe.takes))
    gate.hold = False
    while len(probe.takes) <= frames_ahead and not tb.watchdog.failed:
        await RisingEdge(dut.clk)
    sources.closed = False
    taken = h.now()
    tb.log.info("%s: b's replayed CES1 taken, sources go on at clock %d", label, taken)
    await h.drain()
    if not await h.wait_complete([first, old, new], 200_000):
        h.board.error(f"{label}: the bursts did not finish")

    # Measure whether b's replayed CES1 arrived at hm_chest after b's cut with none valid
    b_id = 1
    cut = next(((c, x) for c, x in chest.cuts if x["burst_id"] == b_id and x["none_valid"]), None)
    ces1 = [c for c, replay, burst, kind in chest.frames if replay and burst == b_id and kind == KIND_CES1]
    replay_frames = [(c, kind) for c, replay, burst, kind in chest.frames if replay and burst == b_id]
    owned = [(c, bank) for c, bank, burst, replay in chest.banks if burst == b_id and replay]
    tb.log.info("%s: cut of b with none valid at hm_chest at clock %s, b's replayed frames (clock, kind) %s, banks "
                "taken (clock, bank, burst, replay) %s, chest errors %s", label, None if cut is None else cut[0],
                replay_frames, chest.banks, chest.errors)
    if cut is None or not ces1 or not ces1[0] > cut[0]:
        h.board.error(f"{label}: b's replayed CES1 arrived at {ces1} against the cut at {cut}, so the case was not "
                      f"reached")
    else:
        tb.log.info("%s: b's replayed CES1 reached hm_chest %d clocks after the cut, which came %d clocks after the "
                    "take", label, ces1[0] - cut[0], cut[0] - taken)
    if owned:
        h.board.error(f"{label}: a replay bank was taken for b at {owned}")
    if chest.errors:
        h.board.error(f"{label}: hm_chest raised error_o at clocks {chest.errors}")

    # Compare every record with the model, given the replay decisions of the records
    decisions = {k: int(item.fallback == 0) for k, item in enumerate((first, old, new)) if item.fallback is not None}
    antennas = airif.antennas(cfg)
    assert all(h.dc_low[a] == h.dc_high[a] for a in antennas), "the DC state is a range, so the model is not exact"
    settings = receiver.Options(num_antennas=tb.num_antennas, dc_state=list(h.dc_low), clip_limit=h.clip_limit,
                                replay_decisions=decisions)
    run = receiver.Receiver(settings).run_stream(stream.re, stream.im, [(0, cfg_ahead), (switch, cfg)])
    compare_with_model(h, run, [first, old, new], label)
    records = [(r.header["symbol"], r.header["abort"], r.header["none_valid"]) for r in old.records]
    if records != [(0, 1, 1)]:
        h.board.error(f"{label}: b's records (symbol, abort, none valid) {records}, one abort record with none valid "
                      f"expected")

    # Check the counters, with no chest error
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += 3
    h.expected["CNT_ABORTS"] += 1
    h.expected["CNT_DROPPED_SYMBOLS"] += CES_SYMBOLS
    await h.check_counters(label)
    errors = await hm_regs.read(tb, CHEST_ERRORS_ADDRESS)
    if errors:
        h.board.error(f"{label}: CNT_CHEST_ERRORS reads {errors}")
    await h.check_last_burst(new, f"{label}, burst b + 1")
    pending = irq_mask("COMMIT_APPLIED", "BURST_ADMITTED", "BURST_DONE", "BURST_ABORT")
    if new.fallback:
        pending |= irq_mask("FALLBACK")
    await h.check_irq(pending, label)
    watch.check()
    h.finish(allow_latency=True)
