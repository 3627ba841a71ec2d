"""Top-level testbench: antenna drivers, LLR decoder, scoreboard and watchdog."""

import logging
import os
from dataclasses import dataclass, field

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Lock, RisingEdge, Timer
from cocotbext.apb import ApbBus, ApbMaster
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource

from hm_model import airif, channel, receiver
from hm_regs import default_config, read as read_register

# Compare the model's stage values with the record when an LLR differs
ISOLATE = os.environ.get("HM_ISOLATE", "1") == "1"

# Header fields that the model predicts for every record
MODEL_FIELDS = ("tag", "snr", "first", "last", "abort", "fallback", "ant_drop", "none_valid")
ABORT_FIELDS = ("tag", "first", "last", "abort", "none_valid")

CLOCK_NS = 10
LLR_BITS = 6
LLR_LANES = 8

# Header beat fields as (name, lsb, width)
HEADER_FIELDS = (
    ("burst_id", 0, 8),
    ("symbol", 8, 10),
    ("tag", 18, 8),
    ("snr", 26, 8),
    ("first", 34, 1),
    ("last", 35, 1),
    ("abort", 36, 1),
    ("fallback", 37, 1),
    ("ant_drop", 38, 1),
    ("none_valid", 39, 1),
    ("reserved", 40, 8),
)


def decode_header(word):
    return {name: (word >> lsb) & ((1 << width) - 1) for name, lsb, width in HEADER_FIELDS}


def decode_llrs(word):
    """Eight signed 6-bit LLR lanes, lane 0 in the low bits."""
    lanes = [(word >> (LLR_BITS * i)) & ((1 << LLR_BITS) - 1) for i in range(LLR_LANES)]
    return [v - (1 << LLR_BITS) if v >> (LLR_BITS - 1) else v for v in lanes]


@dataclass
class Record:
    header: dict
    llr: np.ndarray
    time_ns: float = 0.0

    @property
    def key(self):
        return (self.header["burst_id"], self.header["symbol"], self.header["abort"])


class RecordDecoder:
    """Split the LLR stream into records, resynchronizing on every header beat.

    A header that arrives before the tlast of the record in progress ends
    that record, which is then discarded as cut.
    """

    def __init__(self, log):
        self.log = log
        self.records = []
        self.cut = 0
        self.orphan_beats = 0
        self.current = None

    def feed(self, frame, time_ns=0.0):
        words = list(frame.tdata)
        users = frame.tuser if isinstance(frame.tuser, list) else [frame.tuser or 0] * len(words)
        for i, (word, user) in enumerate(zip(words, users)):
            last = i == len(words) - 1
            if user:
                if self.current is not None:
                    self.cut += 1
                    self.log.info("record of burst %d symbol %d cut after %d beats", self.current[0]["burst_id"], self.current[0]["symbol"], len(self.current[1]))
                self.current = (decode_header(word), [])
            elif self.current is None:
                self.orphan_beats += 1
            else:
                self.current[1].append(decode_llrs(word))
            if last and self.current is not None:
                header, beats = self.current
                self.records.append(Record(header, np.array(beats, dtype=np.int64).reshape(-1, LLR_LANES), time_ns))
                self.current = None


@dataclass
class ExpectedBurst:
    """What the scoreboard expects of one transmitted burst."""

    cfg: dict
    burst: airif.Burst
    locks: bool = True
    llr: list = None
    symbols: int = None
    records: list = field(default_factory=list)
    alternatives: list = field(default_factory=list)

    def __post_init__(self):
        if self.symbols is None:
            self.symbols = self.cfg["num_symbols"]


class ModelStream:
    """Every sample sent since the last rst_n, with the configurations that were active."""

    def __init__(self, num_antennas, log):
        self.num_antennas = num_antennas
        self.log = log
        self.clear()

    def clear(self):
        self.re = [[] for _ in range(self.num_antennas)]
        self.im = [[] for _ in range(self.num_antennas)]
        self.vectors = 0
        self.activations = []
        self.exact = True
        self.run = None

    def activate(self, cfg):
        self.activations.append((self.vectors, dict(cfg)))

    def append(self, re, im):
        for a in range(self.num_antennas):
            self.re[a].append(np.asarray(re[a], dtype=np.int64))
            self.im[a].append(np.asarray(im[a], dtype=np.int64))
        self.vectors += len(re[0])

    def samples(self):
        return [np.concatenate(x) for x in self.re], [np.concatenate(x) for x in self.im]

    def evaluate(self, options=None):
        """Run the model over everything sent so far; None when it cannot predict the records."""
        if not self.exact or not self.activations or self.activations[0][0] != 0:
            return None
        re, im = self.samples()
        options = options or receiver.Options(num_antennas=self.num_antennas)
        try:
            self.run = receiver.run_stream(re, im, self.activations, options)
        except NotImplementedError as reason:
            self.log.info("model skipped: %s", reason)
            self.exact = False
            return None
        return self.run


class Scoreboard:
    """Match records to bursts in order of first appearance and check each one.

    With a model run, every record is also compared bit-exactly with the model
    record of the same burst id and symbol, and every model record must leave
    exactly once.
    """

    def __init__(self, log, hard_decisions=True):
        self.log = log
        self.hard_decisions = hard_decisions
        self.expected = []
        self.by_id = {}
        self.next_burst = 0
        self.errors = []
        self.bit_errors = 0
        self.bits = 0
        self.llr_mismatches = 0
        self.model = {}
        self.model_seen = {}
        self.model_checked = 0
        self.stream = None
        self.diagnosed = set()
        self.stage_reports = []

    def set_model(self, run, stream=None):
        """Expect the records of a model run over the whole stream since reset."""
        self.stream = stream
        self.model = {}
        if run is None:
            return
        for record in run.records:
            h = record.header
            self.model[(h["burst_id"], h["symbol"], h["abort"])] = record
        self.log.info("model predicts %d records of %d bursts", len(self.model), sum(1 for t in run.bursts if t.admitted))

    def expect(self, item):
        self.expected.append(item)

    def error(self, text):
        self.errors.append(text)
        self.log.error(text)

    def _burst_for(self, burst_id):
        if burst_id not in self.by_id:
            while self.next_burst < len(self.expected) and not self.expected[self.next_burst].locks:
                self.next_burst += 1
            if self.next_burst >= len(self.expected):
                self.error(f"records of burst id {burst_id} match no transmitted burst")
                return None
            self.by_id[burst_id] = self.expected[self.next_burst]
            self.next_burst += 1
        return self.by_id[burst_id]

    def check_model(self, record):
        """Compare one record with the model; return False when the model has no such record."""
        hdr = record.header
        key = (hdr["burst_id"], hdr["symbol"], hdr["abort"])
        want = self.model.get(key)
        if want is None:
            self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']} abort {hdr['abort']}: record not predicted by the model")
            return False
        self.model_seen[key] = self.model_seen.get(key, 0) + 1
        self.model_checked += 1
        for name in ABORT_FIELDS if hdr["abort"] else MODEL_FIELDS:
            if hdr[name] != want.header[name]:
                self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']}: header {name} {hdr[name]}, model {want.header[name]}")
        if hdr["abort"]:
            return True
        bits = want.llr.shape[1]
        if record.llr.shape[0] != want.llr.shape[0]:
            return True
        seen = record.llr[:, :bits]
        bad = np.argwhere(seen != want.llr)
        if len(bad):
            self.llr_mismatches += len(bad)
            first = bad[0]
            self.error(
                f"burst {hdr['burst_id']} symbol {hdr['symbol']}: {len(bad)} LLRs differ from the model, first at data "
                f"subcarrier {first[0]} bit {first[1]}: {seen[first[0], first[1]]} vs {want.llr[first[0], first[1]]}"
            )
            if ISOLATE and hdr["burst_id"] not in self.diagnosed:
                self.diagnosed.add(hdr["burst_id"])
                report = isolate(record, want)
                self.stage_reports.append(report)
                self.log.error("stage isolation: %s", report)
        return True

    def check(self, record):
        hdr = record.header
        if self.model:
            self.check_model(record)
        item = self._burst_for(hdr["burst_id"])
        if item is None:
            return
        if not item.records and hdr["tag"] != item.cfg["tag"]:
            for other in item.alternatives:
                if other["tag"] == hdr["tag"]:
                    self.log.info("burst id %d runs on the alternative set 0x%02x", hdr["burst_id"], hdr["tag"])
                    item.cfg = other
        item.records.append(record)
        cfg = item.cfg
        if hdr["tag"] != cfg["tag"]:
            self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']}: tag {hdr['tag']} but its burst ran with {cfg['tag']}")
        if hdr["abort"]:
            if len(record.llr):
                self.error(f"abort record of burst {hdr['burst_id']} carries {len(record.llr)} LLR beats")
            return
        if hdr["symbol"] >= item.symbols:
            self.error(f"burst {hdr['burst_id']}: symbol {hdr['symbol']} beyond its {item.symbols}")
            return
        n_data = len(airif.data_subcarriers(cfg))
        bits = airif.BITS_PER_SYMBOL[cfg["modulation"]]
        if record.llr.shape != (n_data, LLR_LANES):
            self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']}: {record.llr.shape[0]} beats, expected {n_data}")
            return
        if hdr["first"] != (hdr["symbol"] == 0) or hdr["last"] != (hdr["symbol"] == item.symbols - 1):
            self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']}: first/last flags {hdr['first']}/{hdr['last']}")
        if np.any(record.llr[:, bits:] != 0):
            self.error(f"burst {hdr['burst_id']} symbol {hdr['symbol']}: unused LLR lanes not zero")
        if item.llr is not None:
            want = item.llr[hdr["symbol"]]
            bad = np.count_nonzero(record.llr[:, :bits] != want)
            if bad:
                self.llr_mismatches += bad
                first = np.argwhere(record.llr[:, :bits] != want)[0]
                self.error(
                    f"burst {hdr['burst_id']} symbol {hdr['symbol']}: {bad} LLRs differ from the model, "
                    f"first at subcarrier {first[0]} bit {first[1]}: {record.llr[first[0], first[1]]} vs {want[first[0], first[1]]}"
                )
        if self.hard_decisions and hdr["symbol"] < len(item.burst.bits):
            sent = item.burst.bits[hdr["symbol"]].reshape(-1, bits)
            decided = (record.llr[:, :bits] < 0).astype(np.int64)
            self.bit_errors += int(np.count_nonzero(decided != sent))
            self.bits += sent.size

    def finish(self, allow_missing=False):
        """Check that every symbol of every locked burst left exactly once."""
        for key, count in self.model_seen.items():
            if count > 1:
                self.error(f"burst {key[0]} symbol {key[1]} left {count} times")
        if self.model and not allow_missing:
            missing = sorted(k for k in self.model if k not in self.model_seen)
            if missing:
                self.error(f"{len(missing)} model records never left, first {missing[0]}")
        if self.model:
            self.log.info("%d records compared bit-exactly with the model, %d LLRs differ", self.model_checked, self.llr_mismatches)
        for number, item in enumerate(self.expected):
            if not item.locks:
                continue
            seen = [r.header["symbol"] for r in item.records if not r.header["abort"]]
            aborted = [r for r in item.records if r.header["abort"]]
            duplicates = {s for s in seen if seen.count(s) > 1}
            if duplicates:
                self.error(f"burst {number}: symbols {sorted(duplicates)} left more than once")
            if aborted:
                continue
            missing = sorted(set(range(item.symbols)) - set(seen))
            if missing and not allow_missing:
                self.error(f"burst {number}: symbols {missing[:8]} never left")
            if seen != sorted(seen):
                self.error(f"burst {number}: symbols left out of order")
        return not self.errors


def isolate(record, want):
    """Name the unit boundary that most likely explains an LLR mismatch.

    The model's own stage values are compared with what the record shows.
    """
    hdr = record.header
    trace = want.trace
    bits = want.llr.shape[1]
    seen = record.llr[:, :bits]
    diff = np.abs(seen - want.llr)
    share = np.count_nonzero(diff) / diff.size
    sign_flips = np.count_nonzero(np.sign(seen) != np.sign(want.llr))
    notes = [f"{share:.1%} of the lanes differ, largest by {int(diff.max())}, {sign_flips} sign flips"]
    if hdr["snr"] != want.header["snr"]:
        notes.append(f"header SNR {hdr['snr']} against model {want.header['snr']}, so the pilots into hm_track already differ")

    if share < 0.05 and diff.max() <= 1 and hdr["snr"] == want.header["snr"]:
        notes.append("isolated 1-LSB differences point at the rounding in hm_eq readout or hm_demap")
    elif hdr["snr"] != want.header["snr"]:
        notes.append(
            f"model burst start {trace.start}, frequency word {trace.freq}, noise codes {list(trace.chest.noise_code)}: "
            "read LB_START and LB_FREQ to separate hm_acq/hm_fine from hm_nco/hm_fft/hm_chest/hm_eq"
        )
    else:
        notes.append("pilots agree, so the difference is in the hm_eq data path (combining, reciprocal, readout) or hm_demap")
    return "; ".join(notes)


def pacing(period, rng, jitter=0.0, stall_every=0, stall_cycles=0):
    """Pause flags of one antenna: one sample per `period` clocks, jittered, with stalls."""
    cycle = 0
    while True:
        if stall_every and cycle and cycle % stall_every == 0:
            for _ in range(stall_cycles):
                yield True
        gap = period
        if jitter and rng.random() < jitter:
            gap += int(rng.choice((-1, 1)))
        for _ in range(max(gap, 1) - 1):
            yield True
        yield False
        cycle += gap


def backpressure(pattern, rng):
    """Pause flags of the LLR sink: none, random, bursty or long hold-offs."""
    if pattern == "none":
        while True:
            yield False
    elif pattern == "random":
        while True:
            yield bool(rng.random() < 0.5)
    elif pattern == "bursty":
        while True:
            for _ in range(int(rng.integers(1, 200))):
                yield False
            for _ in range(int(rng.integers(1, 400))):
                yield True
    elif pattern == "holdoff":
        while True:
            for _ in range(5000):
                yield False
            for _ in range(3000):
                yield True
    else:
        raise ValueError(pattern)


class Watchdog:
    """Fail the test when neither input nor output moves for `limit` clocks.

    The wrapper counts the clocks since the last transfer, so the check runs
    only every CHECK_CLOCKS clocks.
    """

    CHECK_CLOCKS = 1024

    def __init__(self, tb, limit):
        self.tb = tb
        self.limit = limit
        self.failed = None

    async def run(self):
        dut = self.tb.dut
        clocks = 0
        allowed_at = 0
        while True:
            await ClockCycles(dut.clk, self.CHECK_CLOCKS)
            clocks += self.CHECK_CLOCKS

            # Count idle time only from the last check at which idling was allowed
            if self.tb.idle_allowed:
                allowed_at = clocks
                continue
            idle = min(int(dut.idle_clocks.value), clocks - allowed_at)
            if idle >= self.limit:
                self.failed = f"no input or output transfer for {idle} clocks"
                self.tb.log.error(self.failed)
                await self.report()
                return

    async def report(self):
        """Log the port levels and STATUS at the moment the watchdog fires."""
        dut = self.tb.dut
        levels = [f"ant{a} valid {int(getattr(dut, f's_ant{a}_tvalid').value)} ready {int(getattr(dut, f's_ant{a}_tready').value)}"
                  for a in range(self.tb.num_antennas)]
        levels.append(f"llr valid {int(dut.m_llr_tvalid.value)} ready {int(dut.m_llr_tready.value)}")
        self.tb.log.error("ports: %s", ", ".join(levels))
        word = await read_register(self.tb, "STATUS")
        self.tb.log.error("STATUS 0x%08x: sequencer %d, streaming %d, dropped 0x%x, stalled 0x%x",
                          word, (word >> 16) & 7, (word >> 19) & 1, (word >> 20) & 15, (word >> 24) & 15)


class SerialApb:
    """APB master that lets one access through at a time.

    The master hands read data back through one shared queue, and a waiting
    read drops every entry that is not its own. Two coroutines reading at
    once, such as the replay status poll and a test's own reads, could then
    lose a response and spin without simulated time passing.
    """

    def __init__(self, master):
        self.master = master
        self.lock = Lock()

    def __getattr__(self, name):
        return getattr(self.master, name)

    async def read(self, *args, **kwargs):
        async with self.lock:
            return await self.master.read(*args, **kwargs)

    async def write(self, *args, **kwargs):
        async with self.lock:
            return await self.master.write(*args, **kwargs)


class Testbench:
    """Clock, resets, antenna sources, LLR sink, APB master and checkers."""

    def __init__(self, dut, build=0, seed=1, watchdog_cycles=200_000):
        self.dut = dut
        self.log = logging.getLogger("cocotb.tb")
        self.log.setLevel(logging.INFO)
        self.rng = np.random.default_rng(seed)
        self.num_antennas = 4 if build == 0 else 2
        self.idle_allowed = False

        # Quiet the per-beat logs, because a source flushed by rst_n prints its whole frame
        for name in ("cocotb.apb_host", "cocotb.hm_tb_top", "cocotb.hm_tb_top.m_llr"):
            logging.getLogger(name).setLevel(logging.WARNING)
        for a in range(4):
            logging.getLogger(f"cocotb.hm_tb_top.s_ant{a}").setLevel(logging.ERROR)

        # Antenna sources drop their queued samples in rst_n, as the ADC data is lost then
        self.sources = [
            AxiStreamSource(AxiStreamBus.from_prefix(dut, f"s_ant{a}"), dut.clk, dut.rst_n, reset_active_level=False, byte_size=24)
            for a in range(4)
        ]
        self.sink = AxiStreamSink(AxiStreamBus.from_prefix(dut, "m_llr"), dut.clk, byte_size=48)
        self.apb = SerialApb(ApbMaster(ApbBus.from_entity(dut), dut.clk))
        self.apb.log.setLevel(logging.WARNING)

        self.decoder = RecordDecoder(self.log)
        self.scoreboard = Scoreboard(self.log)
        self.stream = ModelStream(self.num_antennas, self.log)
        self.bit_exact = os.environ.get("HM_BIT_EXACT", "1") == "1"
        self.watchdog = Watchdog(self, watchdog_cycles)
        self.set_pacing(4)
        self.set_backpressure("none")
        cocotb.start_soon(self._collect())
        cocotb.start_soon(self.watchdog.run())

    # Arrival times

    def track_arrivals(self):
        """Count clocks and note the clock at which every sample vector is complete at the ports."""
        self.cycle = 0
        self.arrivals = []
        cocotb.start_soon(self._watch_arrivals())

    async def _watch_arrivals(self):
        dut = self.dut
        taken = [0] * self.num_antennas
        valid = [getattr(dut, f"s_ant{a}_tvalid") for a in range(self.num_antennas)]
        ready = [getattr(dut, f"s_ant{a}_tready") for a in range(self.num_antennas)]
        self.commit_cycles = []
        while True:
            await RisingEdge(dut.clk)
            self.cycle += 1

            # Note the edge that ends the access phase of every CTRL.COMMIT write
            if int(dut.psel.value) and int(dut.penable.value) and int(dut.pwrite.value) and int(dut.pready.value):
                if int(dut.paddr.value) == 0x008 and int(dut.pwdata.value) & 0x2:
                    self.commit_cycles.append(self.cycle)
            for a in range(self.num_antennas):
                if int(valid[a].value) and int(ready[a].value):
                    taken[a] += 1
            while len(self.arrivals) < min(taken):
                self.arrivals.append(self.cycle)

    # Stimulus pacing

    def set_pacing(self, period, jitter=0.0, stall_every=0, stall_cycles=0, antenna=None):
        for a, src in enumerate(self.sources):
            if antenna is None or antenna == a:
                src.set_pause_generator(pacing(period, self.rng, jitter, stall_every, stall_cycles))

    def set_backpressure(self, pattern):
        self.sink.set_pause_generator(backpressure(pattern, self.rng))

    # Resets

    async def start(self):
        """Assert both resets, start the clock and release the resets after a few clocks."""
        dut = self.dut

        # Make a falling reset edge before the first clock edge. A reset that is
        # low from the random initial state gives the simulator no edge, so the
        # asynchronous resets would act only at the first clock edge.
        dut.rst_n.value = 1
        dut.presetn.value = 1
        await Timer(1, "ns")
        dut.rst_n.value = 0
        dut.presetn.value = 0
        await Timer(1, "ns")
        cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start())
        await ClockCycles(dut.clk, 8)
        dut.rst_n.value = 1
        dut.presetn.value = 1
        self.reset_model(default_config(0 if self.num_antennas == 4 else 1))
        await ClockCycles(dut.clk, 8)

    # Antenna streams

    def applied(self, cfg):
        """Note a configuration that became active while the inputs are idle."""
        self.stream.activate(cfg)

    def model_unknown(self, reason):
        """Stop the bit-exact comparison, because the model cannot place an event of the test."""
        if self.stream.exact:
            self.log.info("bit-exact comparison off for the rest of the test: %s", reason)
        self.stream.exact = False
        self.scoreboard.set_model(None)

    def reset_model(self, cfg):
        """Start the model stream again after rst_n, with the set that is active then."""
        self.stream.clear()
        self.stream.activate(cfg)

    def send(self, re, im):
        """Queue one block of ADC codes per antenna (lists of int arrays)."""
        self.stream.append(re, im)
        if self.bit_exact and self.stream.exact:
            run = self.stream.evaluate()
            self.scoreboard.set_model(run, self.stream)
        for a in range(self.num_antennas):
            words = [channel.pack_sample(r, i) for r, i in zip(re[a], im[a])]
            self.sources[a].send_nowait(AxiStreamFrame(words))

    def send_float(self, streams, full_scale=1.0):
        re, im = zip(*(channel.adc(x, full_scale) for x in streams))
        self.send(re, im)
        return re, im

    async def drain_inputs(self):
        """Wait until every antenna source has sent its samples, or the watchdog fires."""
        while not all(self.sources[a].idle() for a in range(self.num_antennas)):
            await ClockCycles(self.dut.clk, 64)
            assert self.watchdog.failed is None, self.watchdog.failed

    # Output

    async def _collect(self):
        while True:
            frame = await self.sink.recv(compact=False)
            before = len(self.decoder.records)
            self.decoder.feed(frame, cocotb.utils.get_sim_time("ns"))
            for record in self.decoder.records[before:]:
                self.scoreboard.check(record)

    async def wait_records(self, count, cycles):
        """Wait until `count` records arrived or `cycles` clocks passed."""
        for _ in range(cycles // 100):
            if len(self.decoder.records) >= count or self.watchdog.failed:
                break
            await ClockCycles(self.dut.clk, 100)
        return len(self.decoder.records)

    def assert_clean(self, allow_missing=False):
        assert self.watchdog.failed is None, self.watchdog.failed
        ok = self.scoreboard.finish(allow_missing)
        assert ok, f"{len(self.scoreboard.errors)} scoreboard errors, first: {self.scoreboard.errors[0]}"
        assert self.decoder.orphan_beats == 0, f"{self.decoder.orphan_beats} LLR beats outside any record"
