"""Top-level tests of reconfiguration, antenna drop, timeouts and statistics."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamFrame

import hm_regs
from hm_env import ABORT_FIELDS, CLOCK_NS, MODEL_FIELDS, ExpectedBurst, Testbench
from hm_model import airif, channel, ingress, receiver, stimulus
from hm_reconfig import (
    UNKNOWN_CUT,
    ConditioningProbe,
    PlannedBurst,
    SetScoreboard,
    describe,
    illegal_set,
    kept_symbols,
    latency_bound,
    random_set,
    symbol_end,
    validate,
)

BUILD = int(os.environ.get("HM_BUILD", "0"))
FULL = os.environ.get("HM_FULL") == "1"
SNR_DB = 35.0
BACKOFF_DB = 12.0
TIME_MASK = (1 << 24) - 1

IRQ_BITS = {
    "COMMIT_APPLIED": 0,
    "COMMIT_REJECTED": 1,
    "BURST_ADMITTED": 2,
    "MISSING_LOCK": 3,
    "FALSE_ALARM": 4,
    "BURST_ABORT": 5,
    "ANT_DROP": 6,
    "OVERFLOW": 7,
    "FALLBACK": 8,
    "BURST_DONE": 9,
}
IRQ_ALL = (1 << len(IRQ_BITS)) - 1

# An APB write call returns before its access phase ends, and irq follows one clock later
IRQ_SETTLE = 5
CLIP_COUNTERS = tuple(f"CNT_CLIPS{a}" for a in range(4))
COUNTERS = ("CNT_BURSTS", "CNT_FALSE_ALARMS", "CNT_MISSING_LOCKS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS",
            "CNT_ANT_DROPS", "CNT_OVERFLOWS", "CNT_REJECTS", *CLIP_COUNTERS, "CNT_REPLAY_TIMEOUTS")
CAUSE = {"none": 0, "preemption": 1, "overflow": 2, "antennas": 3, "timeout": 4}


def irq_mask(*names):
    return sum(1 << IRQ_BITS[n] for n in names)


def signed(value, bits):
    return value - (1 << bits) if value >> (bits - 1) & 1 else value


def full_load_config(log2, cp, **fields):
    """Four antennas at R = 4 with pilots spread over the band; two antennas on the small build."""
    n_fft = 1 << log2
    half = fields.pop("occ_half", 7 * n_fft // 16 - 1)
    pairs = fields.pop("pairs", 8)
    bins = [int(k) for k in np.linspace(-half, half - 2, pairs).round()]
    bins = [k if k not in (0, -1) else k - 2 for k in bins]
    fields.setdefault("ant_mask", 0xF if BUILD == 0 else 0x3)
    fields.setdefault("modulation", airif.QPSK)
    fields.setdefault("det_plateau", max(n_fft // 16, 8))
    return airif.make_config(fft_log2=log2, cp_len=cp, occ_half=half, pilot_bin=bins, **fields)


def paced(period, holds=()):
    """Pause flags for one source: one sample every `period` clocks, with (after, clocks) holds."""
    holds = sorted(holds)
    sent = 0
    while True:
        while holds and holds[0][0] == sent:
            for _ in range(holds.pop(0)[1]):
                yield True
        for _ in range(period - 1):
            yield True
        yield False
        sent += 1


class Harness:
    """Sends chunks of ADC codes at a chosen pacing and ties records to planned bursts."""

    def __init__(self, tb, max_bit_error_rate=0.0):
        self.tb = tb
        self.dut = tb.dut
        self.log = tb.log
        self.rng = tb.rng
        self.cursor = 0
        self.board = SetScoreboard(tb.log, self.arrival_clock, max_bit_error_rate)
        self.expected = dict.fromkeys(COUNTERS, 0)
        self.clips_unknown = set()
        self.active = None
        self.slot = 0
        self.chunk_starts = {}
        self.probe = None
        self.clip_limit = receiver.DEFAULT_CLIP_LIMIT
        tb.bit_exact = False
        tb.scoreboard = self

    # Chunk model

    def start_model(self):
        """Follow the DC state of every antenna, so that each burst chunk can be modelled on its own.

        Where the test cannot place an activation to the sample, an antenna
        that joins or leaves the mask then holds a range of states, lowest
        and highest.
        """
        self.dc_low = [(0, 0)] * self.tb.num_antennas
        self.dc_high = [(0, 0)] * self.tb.num_antennas
        self.model_checked = 0
        self.model_ambiguous = 0

    def switch_position(self, first, length, clock):
        """Chunk position of the first vector that starts in the join after `clock`."""
        arrivals = self.tb.arrivals
        return next((v - first for v in range(first, first + length) if v < len(arrivals) and arrivals[v] + 2 >= clock),
                    length)

    def watch_activations(self):
        """Follow the antenna set of every vector at hm_ingress's output, and keep every sample with HM_DC_PROBE=1."""
        self.probe = ConditioningProbe(self.dut, self.tb.num_antennas, self.log, os.environ.get("HM_DC_PROBE") == "1", self.tb)
        cocotb.start_soon(self.probe.run())

    def switch_vectors(self, first, length, applied, mask=None):
        """Chunk positions at which a set can take effect that STATUS showed applied at clock `applied`.

        The STATUS poll of a commit repeats every 19 clocks or so, so the set
        became active up to 24 clocks earlier. A change of the antenna mask
        is placed exactly at the first vector that hm_ingress emits with the
        new antennas, because the DC state of an antenna that joins or leaves
        follows every sample and a few vectors of a training block or data
        symbol move it across a rounding step.
        """
        if mask is not None and self.probe is not None:
            position = self.probe.switch(first, length, mask)
            if position is None:
                # The set was applied after the chunk's last vector, so the next chunk starts with it
                self.log.info("antenna set 0x%x takes effect after the chunk from vector %d", mask, first)
                position = length
            return range(position, position + 1)
        low = self.switch_position(first, length, applied - 24)
        high = self.switch_position(first, length, applied + 4)
        return range(max(low - 1, 0), min(high + 1, length) + 1)

    def follow_dc(self, re, im, antennas, low, high, begin=0, end=None):
        """Unfrozen DC updates of `antennas` over samples `begin` to `end` from both ends of their range."""
        for a in antennas:
            for bound, states in ((0, low), (1, high)):
                d_re, d_im = states[a]
                x_re, x_im = re[a][begin:end], im[a][begin:end]
                _, d_re, _ = ingress.dc_remove(x_re, np.zeros(len(x_re), dtype=bool), d_re)
                _, d_im, _ = ingress.dc_remove(x_im, np.zeros(len(x_im), dtype=bool), d_im)
                states[a] = (d_re, d_im)

    def switch_dc(self, re, im, before, after, switch, trajectories=None):
        """DC range after a mask change at one of the positions in `switch`.

        `trajectories` maps a leaving antenna to its states before every sample
        (low and high runs); otherwise it is followed here without freeze.
        """
        for a in range(self.tb.num_antennas):
            leaving = a in before and a not in after
            joining = a in after and a not in before
            if not (leaving or joining):
                continue
            ends = []
            for k in switch:
                low, high = list(self.dc_low), list(self.dc_high)

                # Stop a leaving antenna before the instants that the change drops, because
                # the join drains their samples before they reach the DC update
                last = k
                if leaving and self.probe is not None and k < len(re[a]):
                    last = k - self.probe.dropped_before((self.chunk_first + k) & TIME_MASK)
                if leaving and trajectories is not None:
                    (lo_re, lo_im), (hi_re, hi_im) = trajectories[a]
                    low[a], high[a] = (int(lo_re[last]), int(lo_im[last])), (int(hi_re[last]), int(hi_im[last]))
                elif leaving:
                    self.follow_dc(re, im, [a], low, high, 0, last)
                else:
                    begin = k if self.probe is None else self.probe.joined(self.chunk_first, len(re[a]), a, k)
                    self.follow_dc(re, im, [a], low, high, begin)
                ends.extend([low[a], high[a]])
            self.dc_low[a] = (min(e[0] for e in ends), min(e[1] for e in ends))
            self.dc_high[a] = (max(e[0] for e in ends), max(e[1] for e in ends))

    def noise_dc(self, re, im, before, after=None, switch=None):
        """DC range after a noise chunk in which no burst runs, with a mask change at `switch`."""
        after = before if after is None else after
        if self.probe is not None:
            for a in range(self.tb.num_antennas):
                if a in before and a in after:
                    y_re, _, t_re = ingress.dc_remove(re[a], np.zeros(len(re[a]), dtype=bool), self.dc_low[a][0])
                    y_im, _, t_im = ingress.dc_remove(im[a], np.zeros(len(im[a]), dtype=bool), self.dc_low[a][1])
                    self.probe.compare("noise", a, self.chunk_first, re[a], im[a], y_re, y_im,
                                       np.zeros(len(re[a]), dtype=bool), t_re, t_im)
                else:
                    self.probe.forget(a, self.chunk_first, len(re[a]))
        low, high = list(self.dc_low), list(self.dc_high)
        self.follow_dc(re, im, [a for a in before if a in after], low, high)
        if switch is not None:
            self.switch_dc(re, im, before, after, switch)
        for a in before:
            if a in after:
                self.dc_low[a], self.dc_high[a] = low[a], high[a]

    def model_chunk(self, stream, cfg, items, after=None, switch=None, late=None, requests=None):
        """Compare every record of the chunk's bursts with the model run on the chunk with their whole set.

        `late` maps an antenna to the (first, end) chunk vectors that the join
        substitutes, and `requests` maps a frame's first chunk vector to the
        vector from which a drop comes too late for its request.
        """
        antennas = airif.antennas(cfg)
        decisions = {k: int(i.fallback == 0) for k, i in enumerate(items) if i.cfg["block_mode"] and i.fallback is not None}
        runs = []
        ranges = [(self.dc_low, "low")]
        if any(self.dc_low[a] != self.dc_high[a] for a in antennas):
            ranges.append((self.dc_high, "high"))
        for states, _ in ranges:
            options = receiver.Options(num_antennas=self.tb.num_antennas, dc_state=list(states), replay_decisions=decisions,
                                       substituted=late, request_vectors=requests, clip_limit=self.clip_limit)
            model = receiver.Receiver(options)
            run = model.run_stream(stream.re, stream.im, [(0, cfg)])
            run.intervals = model.intervals
            runs.append((run, model.conditioner))

        # Check each burst against the runs, and keep the runs that it matches
        matching = set(range(len(runs)))
        for k, item in enumerate(items):
            fits = []
            for number, (run, _) in enumerate(runs):
                want = {(r.header["symbol"], r.header["abort"]): r for r in run.records if r.header["burst_id"] == k}
                fits.append(self.compare(item, want))
            good = {n for n, problems in enumerate(fits) if not problems}
            if not good:
                for text in fits[0][:4]:
                    self.board.error(f"burst {item.burst_id} ({describe(cfg)}): {text}")
            else:
                matching &= good
                if len(runs) > 1:
                    self.model_ambiguous += 1
            self.model_checked += sum(1 for r in item.records if not r.header["abort"])

        # Carry the DC states of the run that every burst matched
        keep = [runs[n] for n in sorted(matching)] or runs
        if self.probe is not None:
            self.probe_chunk(stream, cfg, keep[0], [i.burst_id for i in items])
        after = antennas if after is None else after
        trajectories = {}
        low, high = list(self.dc_low), list(self.dc_high)
        for position, a in enumerate(antennas):
            ends = [(int(c.state[position][1][-1]), int(c.state[position][3][-1])) for _, c in keep]
            low[a] = (min(e[0] for e in ends), min(e[1] for e in ends))
            high[a] = (max(e[0] for e in ends), max(e[1] for e in ends))
            first, last = keep[0][1].state[position], keep[-1][1].state[position]
            trajectories[a] = ((first[1], first[3]), (last[1], last[3]))
        if switch is not None:
            self.switch_dc(stream.re, stream.im, antennas, after, switch, trajectories)
            low = [self.dc_low[a] if a in antennas and a not in after else low[a] for a in range(len(low))]
            high = [self.dc_high[a] if a in antennas and a not in after else high[a] for a in range(len(high))]
            for a in after:
                if a not in antennas:
                    low[a], high[a] = self.dc_low[a], self.dc_high[a]
        self.dc_low, self.dc_high = low, high

    def probe_chunk(self, stream, cfg, kept, burst_ids):
        """Compare hm_ingress's output over a burst chunk with the conditioner of the run carried on."""
        run, conditioner = kept
        first = self.chunk_starts[id(stream)]
        antennas = airif.antennas(cfg)
        for a in range(self.tb.num_antennas):
            if a not in antennas:
                self.probe.forget(a, first, stream.length)
                continue
            position = antennas.index(a)
            y_re, t_re, y_im, t_im = conditioner.state[position]
            frozen = ingress.active_mask(len(y_re), position, cfg["sample_period"], run.intervals)
            spread = "" if self.dc_low[a] == self.dc_high[a] else f", DC range {self.dc_low[a]} to {self.dc_high[a]}"
            self.probe.compare(f"bursts {burst_ids} ({describe(cfg)}{spread})", a, first, stream.re[a], stream.im[a],
                               y_re, y_im, frozen, t_re, t_im)

    @staticmethod
    def compare(item, want):
        """Differences between the item's records and the model's, as text."""
        problems = []
        for record in item.records:
            hdr = record.header
            key = (hdr["symbol"], hdr["abort"])
            if key not in want:
                if not hdr["abort"] and item.kept not in (None, UNKNOWN_CUT) and hdr["symbol"] >= item.kept:
                    continue
                problems.append(f"symbol {hdr['symbol']} abort {hdr['abort']}: no such record in the model")
                continue
            model = want[key]
            for name in ABORT_FIELDS if hdr["abort"] else MODEL_FIELDS:
                if hdr[name] == model.header[name]:
                    continue
                problems.append(f"symbol {hdr['symbol']}: header {name} {hdr[name]}, model {model.header[name]}")
            if hdr["abort"]:
                continue
            bits = model.llr.shape[1]
            if record.llr.shape[0] != model.llr.shape[0]:
                problems.append(f"symbol {hdr['symbol']}: {record.llr.shape[0]} beats, model {model.llr.shape[0]}")
                continue
            bad = np.argwhere(record.llr[:, :bits] != model.llr)
            if len(bad):
                problems.append(f"symbol {hdr['symbol']}: {len(bad)} LLRs differ from the model, first at data subcarrier "
                                f"{bad[0][0]} bit {bad[0][1]}: {record.llr[bad[0][0], bad[0][1]]} vs {model.llr[bad[0][0], bad[0][1]]}")
        return problems

    async def start(self, cfg):
        """Commit the first set and start counting clocks from the next edge."""
        await RisingEdge(self.dut.clk)
        self.origin_ns = get_sim_time("ns")
        self.tb.track_arrivals()
        assert await hm_regs.configure(self.tb, cfg) == 0, "first set rejected"
        self.active = cfg
        self.slot = await self.active_slot()

    # Clocks

    def now(self):
        return round((get_sim_time("ns") - self.origin_ns) / CLOCK_NS)

    def arrival_clock(self, vector):
        return self.tb.arrivals[vector] if vector < len(self.tb.arrivals) else None

    # Record hook of the testbench

    def set_model(self, run, stream=None):
        """The bit-exact whole-stream model is not used here."""

    def check(self, record):
        self.board.check(record, round((record.time_ns - self.origin_ns) / CLOCK_NS))

    # Stimulus

    def noise(self, count):
        """Gap noise at the level the channel model adds around bursts."""
        re, im = [], []
        scale = 10.0 ** (-BACKOFF_DB / 20.0)
        for _ in range(self.tb.num_antennas):
            x = channel.awgn(np.zeros(count, dtype=complex), SNR_DB, self.rng) * scale
            r, i = channel.adc(x)
            re.append(r)
            im.append(i)
        return re, im

    def send(self, re, im, period, holds=None, skips=None):
        """Queue one chunk on every antenna with aligned pacing; return the vector of its first sample.

        `holds` maps an antenna to (after, clocks) pauses, and `skips` maps an
        antenna to (first, count) samples that its ADC loses during a pause.
        """
        holds = holds or {}
        skips = skips or {}
        first = self.cursor
        for a, source in enumerate(self.tb.sources[: self.tb.num_antennas]):
            keep = np.ones(len(re[a]), dtype=bool)
            for begin, count in skips.get(a, ()):
                keep[begin : begin + count] = False
            self.count_clips(a, re[a][keep], im[a][keep])
            words = [channel.pack_sample(r, i) for r, i in zip(re[a][keep], im[a][keep])]
            source.set_pause_generator(paced(period, holds.get(a, ())))
            source.send_nowait(AxiStreamFrame(words))
        self.cursor += len(re[0])
        self.chunk_clock = self.now()
        self.chunk_period = period
        return first

    def count_clips(self, antenna, re, im):
        """Expect CNT_CLIPS of an active antenna to count the clipped samples that it delivers."""
        clips = int(np.count_nonzero(ingress.clipped(re) | ingress.clipped(im)))
        name = CLIP_COUNTERS[antenna]
        if self.active is not None and self.active["ant_mask"] >> antenna & 1:
            self.expected[name] += clips
        elif clips and name not in self.clips_unknown:
            # Stop checking an inactive antenna's counter, because the Ingress section
            # detects clipping after the join and does not say whether such samples count
            self.log.info("%s not checked from here on: %d clipped samples on an inactive antenna", name, clips)
            self.clips_unknown.add(name)

    async def wait_vector(self, vector, extra=0):
        """Wait until the chunk's vector `vector` (global index) should have arrived, plus `extra` clocks."""
        target = self.chunk_clock + (vector - self.chunk_first) * self.chunk_period + extra
        if target > self.now():
            await ClockCycles(self.dut.clk, target - self.now())

    async def drain(self):
        await self.tb.drain_inputs()

    def burst_chunk(self, cfgs, scenarios=None, gap=None, lead=None, tail=300):
        """Bursts of `cfgs` with noise around them, planned on the scoreboard."""
        n_max = max(airif.fft_size(c) for c in cfgs)
        if scenarios is None:
            scenarios = [channel.Scenario(epsilon=stimulus.random_offset(c, self.rng), snr_db=SNR_DB) for c in cfgs]
        lead = 2 * n_max + 300 if lead is None else lead
        stream = stimulus.burst_stream(cfgs, scenarios, self.tb.num_antennas, self.rng,
                                       gap=gap if gap is not None else lead, tail=tail, lead=lead)
        return stream

    def plan(self, stream, first, **kwargs):
        items = []
        for placed in stream.bursts:
            item = PlannedBurst(placed.burst.cfg, placed.burst, first + placed.start, **kwargs)
            item.epsilon = placed.scenario.epsilon
            item.stream = stream
            items.append(self.board.plan(item))
        return items

    def release(self, items):
        """Drop the samples of bursts that decoded without error."""
        for item in items:
            if not item.bit_errors:
                item.stream = None

    def model_errors(self, item):
        """Hard-decision errors of the model on the same burst's ADC codes, run on its own stream.

        The model starts from a fresh DC state, so this compares error counts, not LLRs.
        """
        cfg = item.cfg
        lead = 2 * airif.fft_size(cfg)
        offset = item.start - self.chunk_starts[id(item.stream)]
        end = min(item.stream.length, offset + symbol_end(0, cfg, cfg["num_symbols"] - 1) + 200)
        re = [np.concatenate([np.zeros(lead, dtype=np.int64), r[:end]]) for r in item.stream.re]
        im = [np.concatenate([np.zeros(lead, dtype=np.int64), i[:end]]) for i in item.stream.im]
        run = receiver.run_stream(re, im, [(0, cfg)], receiver.Options(num_antennas=self.tb.num_antennas))
        bits = airif.BITS_PER_SYMBOL[cfg["modulation"]]
        errors = 0
        for record in run.records:
            if abs(record.trace.start - (lead + offset)) > 4:
                continue
            if not record.header["abort"] and record.header["symbol"] < len(item.burst.bits):
                sent = item.burst.bits[record.header["symbol"]].reshape(-1, bits)
                errors += int(np.count_nonzero((record.llr < 0).astype(np.int64) != sent))
        return errors

    def send_stream(self, stream, period=None, **kwargs):
        period = period or stream.bursts[0].burst.cfg["sample_period"]
        first = self.send(stream.re, stream.im, period, **kwargs)
        self.chunk_first = first
        self.chunk_starts[id(stream)] = first
        return first

    async def wait_complete(self, items, clocks):
        """Wait until every item has left whole or been closed, or `clocks` passed."""
        for _ in range(clocks // 200 + 1):
            if all(item.complete for item in items) or self.tb.watchdog.failed:
                return True
            await ClockCycles(self.dut.clk, 200)
        return all(item.complete for item in items)

    # Registers

    async def active_slot(self):
        return hm_regs.field(await hm_regs.read(self.tb, "STATUS"), 12, 2)

    async def check_counters(self, label):
        for name in COUNTERS:
            if name in self.clips_unknown:
                continue
            value = await hm_regs.read(self.tb, name)
            if value != self.expected[name]:
                self.board.error(f"{label}: {name} reads {value}, expected {self.expected[name]}")

    async def check_last_burst(self, item, label, cause=0, ant_drop=0):
        """LB_* registers against the last admitted burst."""
        ident = await hm_regs.read(self.tb, "LB_ID")
        start = await hm_regs.read(self.tb, "LB_START")
        coarse = signed(await hm_regs.read(self.tb, "LB_COARSE"), 32)
        freq = signed(await hm_regs.read(self.tb, "LB_FREQ"), 32)
        result = await hm_regs.read(self.tb, "LB_RESULT")
        n_fft = airif.fft_size(item.cfg)
        problems = []
        want_id = (item.burst_id or 0) | item.slot << 8 | item.cfg["tag"] << 16 | 1 << 31
        if ident != want_id:
            problems.append(f"LB_ID 0x{ident:08x}, expected 0x{want_id:08x}")
        # Count the start in time indices, which fall behind the instants after some mask changes
        true_start = item.start if self.probe is None else self.probe.time_index(item.start)
        timing = signed((start - true_start) & TIME_MASK, 24)
        if timing or true_start != item.start & TIME_MASK:
            self.log.info("%s: LB_START %d, %+d from the burst start at time index %d (instant %d)",
                          label, start, timing, true_start, item.start)
        if abs(timing) > 2:
            problems.append(f"LB_START {start} is {timing:+d} vectors from the burst start {true_start & TIME_MASK}"
                            f" (instant {item.start})")
        if abs(coarse - 2 * item.epsilon) > 1.5:
            problems.append(f"LB_COARSE {coarse} for an offset of {item.epsilon:+.3f}")
        estimate = freq * n_fft / 2.0**32
        if abs(estimate - item.epsilon) > 0.1:
            problems.append(f"LB_FREQ gives {estimate:+.3f} for an offset of {item.epsilon:+.3f}")
        symbols = item.expected_symbols
        fallback = int(bool(item.cfg["block_mode"]) and item.fallback != 0)
        want = symbols | cause << 16 | fallback << 19 | ant_drop << 20 | 1 << 21
        if result & 0x00FFFFFF != want:
            problems.append(f"LB_RESULT 0x{result:08x}, expected 0x{want:06x} in bits 23:0")
        last = item.last_snr
        if last is not None and result >> 24 != last:
            problems.append(f"LB_RESULT SNR {result >> 24}, last record {last}")
        for text in problems:
            self.board.error(f"{label}: {text}")

    async def check_irq(self, expected, label):
        """IRQ_STATUS holds exactly `expected`, irq follows it, and W1C clears it."""
        pending = await hm_regs.read(self.tb, "IRQ_STATUS")
        if pending != expected:
            names = [n for n, b in IRQ_BITS.items() if (pending ^ expected) >> b & 1]
            self.board.error(f"{label}: IRQ_STATUS 0x{pending:03x}, expected 0x{expected:03x} (differ in {names})")
        await ClockCycles(self.dut.clk, IRQ_SETTLE)
        if int(self.dut.irq.value) != int(pending != 0):
            self.board.error(f"{label}: irq {int(self.dut.irq.value)} with IRQ_STATUS 0x{pending:03x} enabled")
        await hm_regs.write(self.tb, "IRQ_STATUS", pending)
        await ClockCycles(self.dut.clk, IRQ_SETTLE)
        left = await hm_regs.read(self.tb, "IRQ_STATUS")
        if left:
            self.board.error(f"{label}: IRQ_STATUS 0x{left:03x} after W1C")

    def finish(self, allow_latency=False):
        """Fail on any scoreboard error or a missed latency bound; return the figures."""
        lost, duplicated = self.board.finish()
        tb = self.tb
        assert tb.watchdog.failed is None, tb.watchdog.failed
        assert tb.decoder.orphan_beats == 0, f"{tb.decoder.orphan_beats} LLR beats outside any record"
        worst = self.board.worst
        if worst:
            self.log.info("worst latency %d clocks against its bound %d (%s)", *worst)
        bits = sum(i.bits for i in self.board.planned)
        errors = sum(i.bit_errors for i in self.board.planned)
        self.log.info("%d planned bursts, %d records, %d symbols lost, %d duplicated, %d of %d bits wrong, %d cut records",
                      len(self.board.planned), self.board.records, lost, duplicated, errors, bits, tb.decoder.cut)
        assert not self.board.errors, f"{len(self.board.errors)} scoreboard errors, first: {self.board.errors[0]}"
        if not allow_latency:
            failures = self.board.latency_failures
            assert not failures, f"{len(failures)} symbols over the latency bound, first: {failures[0]}"
        return lost, duplicated


def note_snr(harness):
    """Keep the SNR of each burst's last record for LB_RESULT."""
    board = harness.board
    check = board.check

    def wrapped(record, end_clock=None):
        check(record, end_clock)
        item = board.by_id.get(record.header["burst_id"])
        if item is None:
            item = next((i for i in reversed(board.planned) if i.burst_id == record.header["burst_id"]), None)
        if item is not None and not record.header["abort"]:
            if record.header["symbol"] == item.cfg["num_symbols"] - 1:
                item.last_snr = record.header["snr"]

    board.check = wrapped


async def bench(dut, seed, watchdog_cycles=400_000, max_bit_error_rate=0.0):
    tb = Testbench(dut, build=BUILD, seed=seed, watchdog_cycles=watchdog_cycles)
    await tb.start()
    harness = Harness(tb, max_bit_error_rate)
    note_snr(harness)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_ALL)
    return tb, harness


# A record decoded on another set than its own gets about half its hard decisions
# wrong. A 256-QAM burst with two pilot pairs on two antennas shows over ten percent
# at the test's SNR, so the limit is thirty percent, and the error count of every
# burst with an error is compared with the model's.
MIXED_SET_ERROR_RATE = 0.3

# The full run is split into three simulations of 100 bursts, with small FFTs
# drawn most often to keep its length reasonable
TARGET4_BURSTS_PER_PART = 100
TARGET4_SIZES = (7, 7, 7, 8, 8, 9, 9, 10, 11)

# Bit errors above the model's that a burst may show, for the model's fresh DC state
MODEL_ERROR_MARGIN = 2
MODEL_ERROR_SHARE = 0.25


DETECTION_FIELDS = ("fft_log2", "sample_period", "ant_mask", "det_threshold", "det_plateau")


def detector_restarts(old, new):
    return any(old[name] != new[name] for name in DETECTION_FIELDS)


def burst_lead(cfg, restarted):
    """Noise ahead of a burst, past the detector's blind 2N vectors after a restart.

    Target 4 leads every burst so, because its model starts each chunk blind.
    """
    return 2 * airif.fft_size(cfg) + 200


@cocotb.test()
async def target4_reconfiguration(dut):
    """Target 4: commits of legal and illegal sets at random cycles never mix sets, lose or repeat symbols."""
    part = int(os.environ.get("HM_TARGET4_PART", "0"))
    count = int(os.environ.get("HM_TARGET4_BURSTS", TARGET4_BURSTS_PER_PART if FULL else 8))
    tb, h = await bench(dut, seed=41 + part, watchdog_cycles=2_000_000, max_bit_error_rate=MIXED_SET_ERROR_RATE)
    rng = tb.rng
    tag = 1
    first = random_set(rng, BUILD, tag, sizes=TARGET4_SIZES, max_symbols=4)
    await h.start(first)
    h.start_model()
    h.watch_activations()
    h.log.info("target 4: %d bursts, first set %s", count, describe(first))
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    stats = {"applied": 1, "rejected": 0, "busy": 0, "gap": 0, "inside": 0, "preempted": 0, "cut": 0, "left whole": 0, "block": 0, "replayed": 0}
    burst_number = 0
    step = 0
    restarted = True
    while burst_number < count:
        step += 1
        tag += 1
        legal = rng.random() > 0.25
        if legal:
            nxt = random_set(rng, BUILD, tag, sizes=TARGET4_SIZES, max_symbols=4)
            reason = 0
        else:
            nxt, reason = illegal_set(rng, BUILD, random_set(rng, BUILD, tag, sizes=TARGET4_SIZES))
        mode = "gap" if rng.random() < 0.3 and step != 3 else "inside"

        # Make sure the short run has a second commit while one waits
        busy = mode == "inside" and (rng.random() < 0.1 or step == 3)
        stats[mode] += 1
        await hm_regs.write_shadow(tb, nxt)
        expected_irq = 0
        before = h.active

        # Commit in the noise ahead of the burst, so the burst runs on the new set
        if mode == "gap":
            period = h.active["sample_period"]
            length = int(rng.integers(200, 600))
            re, im = h.noise(length)
            h.chunk_first = h.send(re, im, period)
            await ClockCycles(dut.clk, int(rng.integers(1, length * period - 40)))
            await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
            got = await hm_regs.commit_result(tb)
            applied = h.now()
            await h.drain()
            await ClockCycles(dut.clk, 20)

            # Follow the DC states over the noise, with the mask changing where hm_ingress first emits the new set
            changed = nxt["ant_mask"] if nxt["ant_mask"] != h.active["ant_mask"] else None
            switch = h.switch_vectors(h.chunk_first, length, applied, changed) if legal else None
            h.noise_dc(re, im, airif.antennas(h.active), airif.antennas(nxt) if legal else None, switch)
            if got != reason:
                h.board.error(f"step {step}: commit of {describe(nxt)} gave reason {got}, expected {reason}")
            if legal:
                h.active = nxt
                h.slot = await h.active_slot()
            expected_irq |= irq_mask("COMMIT_APPLIED" if legal else "COMMIT_REJECTED")

        # The detector restarts and is blind for 2N vectors after a set with other detection fields
        restarted = restarted or detector_restarts(before, h.active)

        # Send the step's burst, or two when the second preempts the first. The cut
        # lands at least three symbols before the end, because a burst whose last
        # record has left before the new burst locks is not cut.
        cfg = h.active
        preempt = mode == "inside" and cfg["num_symbols"] >= 3 and (rng.random() < 0.15 or not stats["preempted"])
        stats["preempted"] += int(preempt)
        if preempt:
            n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
            cut_symbol = int(rng.integers(0, cfg["num_symbols"] - 2))
            one = h.burst_chunk([cfg], lead=burst_lead(cfg, restarted), tail=0)
            two = h.burst_chunk([cfg], lead=0, tail=150)
            cut = one.bursts[0].start + 2 * n_fft + (cut_symbol + 2) * (n_fft + cp) + int(rng.integers(0, n_fft + cp))
            re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
            im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
            stream = stimulus.Stream(re, im, [one.bursts[0], stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)])
        else:
            stream = h.burst_chunk([cfg], lead=burst_lead(cfg, restarted), tail=150)
        first_vector = h.send_stream(stream)
        items = h.plan(stream, first_vector)
        for item in items:
            item.slot = h.slot
        if preempt:
            items[0].kept = kept_symbols(items[0].start, cfg, items[1].start)
            items[0].cut_optional = True
            if items[0].kept >= cfg["num_symbols"]:
                items[0].kept = None
        stats["block"] += sum(i.cfg["block_mode"] for i in items)
        burst_number += len(items)

        # Commit at a random cycle after the last burst's candidate, so the set waits for its end
        if mode == "inside":
            last = items[-1]
            n_fft = airif.fft_size(cfg)
            earliest = last.start + 2 * n_fft + n_fft // 2 + 40
            await h.wait_vector(earliest)
            room = max((h.chunk_first + stream.length - earliest) * cfg["sample_period"] - 60, 2)
            await ClockCycles(dut.clk, int(rng.integers(1, room)))
            await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
            if busy:
                await ClockCycles(dut.clk, 8)
                waiting = hm_regs.field(await hm_regs.read(tb, "STATUS"), 1, 1)
                if waiting:
                    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
                    await ClockCycles(dut.clk, 8)
                    status = await hm_regs.read(tb, "STATUS")
                    if hm_regs.field(status, 4, 5) != hm_regs.REASONS["BUSY"] or not hm_regs.field(status, 1, 1):
                        h.board.error(f"step {step}: second commit while one waits gave STATUS 0x{status:08x}")
                    stats["busy"] += 1
                    h.expected["CNT_REJECTS"] += 1
                    expected_irq |= irq_mask("COMMIT_REJECTED")
            got = await hm_regs.commit_result(tb)
            applied = h.now()
            if got != reason:
                h.board.error(f"step {step}: commit of {describe(nxt)} gave reason {got}, expected {reason}")
            expected_irq |= irq_mask("COMMIT_APPLIED" if legal else "COMMIT_REJECTED")
        await h.drain()
        done = await h.wait_complete(items, 4 * max(latency_bound(i.cfg) for i in items) + 40_000)
        if not done:
            h.board.error(f"step {step}: bursts {[i.burst_id for i in items]} did not finish")

        # Compare the chunk with the model on its own set, with a set committed inside it
        # taking effect at the first vector that holds its antennas
        after = switch = None
        may_stall = 0
        if mode == "inside" and legal:
            changed = nxt["ant_mask"] if nxt["ant_mask"] != cfg["ant_mask"] else None
            switch = h.switch_vectors(h.chunk_first, stream.length, applied, changed)
            after = airif.antennas(nxt)

            # An antenna that enters after the chunk's last vector, beside one that stays, is late with
            # an empty lane until the next chunk, so it shows ANT_STALLED once the stall timeout passes
            if changed is not None and switch[0] == stream.length and nxt["ant_mask"] & cfg["ant_mask"]:
                may_stall = nxt["ant_mask"] & ~cfg["ant_mask"]
        h.model_chunk(stream, cfg, items, after, switch)
        h.release(items)
        restarted = False
        cut_items = [i for i in items if i.was_cut]
        stats["cut"] += len(cut_items)
        stats["left whole"] += sum(1 for i in items if i.left_whole)
        stats["replayed"] += sum(1 for i in items if i.replayed)
        if mode == "inside" and legal:
            restarted = detector_restarts(h.active, nxt)
            h.active = nxt
            h.slot = await h.active_slot()
        stats["applied" if legal else "rejected"] += 1

        # Check counters, last-burst registers and interrupts against the scoreboard
        h.expected["CNT_BURSTS"] += len(items)
        h.expected["CNT_REJECTS"] += 0 if legal else 1
        h.expected["CNT_ABORTS"] += len(cut_items)
        # Leave out a cut the test did not plan, which the scoreboard has reported already
        h.expected["CNT_DROPPED_SYMBOLS"] += sum(i.cfg["num_symbols"] - i.kept for i in cut_items if i.kept is not None)
        expected_irq |= irq_mask("BURST_ADMITTED", "BURST_DONE")
        if any(i.cfg["block_mode"] and i.fallback != 0 for i in items):
            expected_irq |= irq_mask("FALLBACK")
        if cut_items:
            expected_irq |= irq_mask("BURST_ABORT")
        label = f"step {step} ({mode}{', preempted' if preempt else ''}, {'legal' if legal else f'reason {reason}'})"
        await h.check_counters(label)
        await h.check_last_burst(items[-1], label)
        await h.check_irq(expected_irq, label)
        status = await hm_regs.read(tb, "STATUS")
        want_result = 1 if legal else 2
        if hm_regs.field(status, 0, 2) or hm_regs.field(status, 2, 2) != want_result or hm_regs.field(status, 4, 5) != reason \
                or hm_regs.field(status, 16, 8) or hm_regs.field(status, 24, 4) & ~may_stall or hm_regs.field(status, 28, 4):
            h.board.error(f"{label}: STATUS 0x{status:08x} after the step")
        tb.log.info("%s: %d bursts so far, %s, records %d, errors %d", label, burst_number, describe(h.active),
                    h.board.records, len(h.board.errors))
    for item in h.board.planned:
        if item.bit_errors:
            model = h.model_errors(item)
            tb.log.info("burst %d (%s): %d of %d bits wrong, the model on the same samples %d",
                        item.burst_id, describe(item.cfg), item.bit_errors, item.bits, model)
            if item.bit_errors > model * (1 + MODEL_ERROR_SHARE) + MODEL_ERROR_MARGIN:
                h.board.error(f"burst {item.burst_id}: {item.bit_errors} bit errors, the model {model}")
    tb.log.info("target 4: %d data records compared with the model run on their chunk and set, %d bursts modelled "
                "from both ends of an antenna's DC range", h.model_checked, h.model_ambiguous)
    lost, duplicated = h.finish()
    tb.log.info("target 4: %s", stats)
    tb.log.info("target 4: %d bursts, %d records, %d symbols lost, %d duplicated, worst latency %s",
                burst_number, h.board.records, lost, duplicated, h.board.worst)


class RequestProbe:
    """Clock and first useful sample of every frame request the scheduler issues."""

    def __init__(self, harness):
        self.harness = harness
        self.requests = []
        top = harness.dut.u_top
        self.valid, self.ready, self.request = top.req_valid, top.req_ready, top.req
        self.shift = len(self.request) - 25

    async def run(self):
        clk = self.harness.dut.clk
        while True:
            await RisingEdge(clk)
            if int(self.valid.value) and int(self.ready.value):
                self.requests.append((self.harness.now(), int(self.request.value) >> self.shift & TIME_MASK))

    def clock_of(self, first_sample):
        return next((c for c, t in self.requests if t == first_sample & TIME_MASK), None)


def transform_delay(cfg):
    """Clocks from the last beat of a frame into the transform to its last bin (FFT section, Output)."""
    log2 = cfg["fft_log2"]
    n_act = len(airif.antennas(cfg))
    return (airif.fft_size(cfg) - 1) * n_act + log2 + 6 * ((log2 - 1) // 2) + 3


def data_subcarriers(cfg):
    return len(airif.data_subcarriers(cfg))


def acquisition_limit(cfg):
    """A_max: clocks from the last training sample to the CES1 request for which the first symbol meets the bound."""
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    return 3 * n_fft + 20 * cp - data_subcarriers(cfg) + 233


def backlog(old):
    """B_old: clocks by which the old burst's last frame ends after its last sample."""
    n_fft, cp, period = airif.fft_size(old), old["cp_len"], old["sample_period"]
    n_act = len(airif.antennas(old))
    first = 4 * n_fft + 8 * cp - data_subcarriers(old) + 374
    return max(0, first - (old["num_symbols"] - 1) * ((n_fft + cp) * period - n_fft * n_act))


def minimum_gap(old, new):
    """G_min: clocks from the old burst's last sample to the new burst's first training sample."""
    return backlog(old) + transform_delay(old) - 2 * airif.fft_size(new) * new["sample_period"] - acquisition_limit(new)


# Old burst's data symbols and new burst's N and CP of each R2 case
R2_CASES = {
    "n128_after_s16": (16, 7, 8),
    "n128_after_s1": (1, 7, 8),
    "n128_cp32_after_s16": (16, 7, 32),
    "n512_after_s16": (16, 9, 32),
}


async def large_to_small(dut, case, short_gap=None):
    """A full-load 2048-point burst followed by a smaller burst at the minimum gap or a given shorter one."""
    old_symbols, log2, cp = R2_CASES[case]
    seed = {"n128_after_s16": 51, "n128_after_s1": 54, "n512_after_s16": 57, "n128_cp32_after_s16": 61}[case]
    seed += 0 if short_gap is None else {2224: 1, 1000: 3, 1032: 4}.get(short_gap, 2)
    tb, h = await bench(dut, seed=seed)
    large = full_load_config(11, 128, tag=0x20, num_symbols=old_symbols)
    if log2 == 7:
        small = full_load_config(7, cp, tag=0x21, num_symbols=8, occ_half=52, pairs=4)
    else:
        small = full_load_config(log2, cp, tag=0x21, num_symbols=8)
    await h.start(large)
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    probe = RequestProbe(h)
    cocotb.start_soon(probe.run())

    # Place the new burst's first training sample the smallest whole number of
    # vectors at or past the gap after the old burst's last sample
    period = large["sample_period"]
    g_min = minimum_gap(large, small)
    gap_clocks = g_min if short_gap is None else short_gap
    gap = max(-(-gap_clocks // period) - 1, 0)
    tb.log.info("R2 %s: backlog %d, transform delay %d, G_min %d clocks, sending %d vectors of gap (%d clocks at the ports)",
                case, backlog(large), transform_delay(large), g_min, gap, (gap + 1) * period)

    # Send both bursts in one stream and commit the small set inside the large burst's data
    stream = h.burst_chunk([large, small], gap=gap, lead=2 * 2048 + 300)
    first = h.send_stream(stream, period)
    old, new = h.plan(stream, first)
    old.slot = h.slot

    # The change of N refills the detector's line at the first vector after the old burst's
    # end. Below G_min, a training block that reaches the detector before the window is
    # valid again need not be received (Latency section).
    promised = short_gap is None or gap >= 2 * airif.fft_size(small) + 1
    new.optional = not promised
    await hm_regs.write_shadow(tb, small)
    await h.wait_vector(old.start + 2 * 2048 + (max(old_symbols - 3, 0) + 2) * (2048 + 128) + 100)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    assert await hm_regs.commit_result(tb) == 0, "small set rejected"
    new.slot = await h.active_slot()
    await h.drain()
    await h.wait_complete([old, new] if promised else [old], 150_000)
    await ClockCycles(dut.clk, 20_000 if not promised else 0)
    admitted = new.burst_id is not None
    tb.log.info("R2 %s: the new burst starts %d vectors after the old one, %s; it was %sadmitted", case, gap,
                "reception promised" if promised else "before the detector's window is valid again", "" if admitted else "not ")
    h.expected["CNT_BURSTS"] += 2 if admitted else 1
    if not promised:
        for name in ("CNT_FALSE_ALARMS", "CNT_MISSING_LOCKS"):
            h.expected[name] = await hm_regs.read(tb, name)
    await h.check_counters("R2")
    await h.check_last_burst(new if admitted else old, "R2")
    irq = irq_mask("COMMIT_APPLIED", "BURST_ADMITTED", "BURST_DONE")
    if not promised:
        irq |= await hm_regs.read(tb, "IRQ_STATUS") & irq_mask("FALSE_ALARM", "MISSING_LOCK")
    await h.check_irq(irq, "R2")

    # Report the new burst's CES1 request and latency symbol by symbol
    n_new = airif.fft_size(small)
    bound = latency_bound(small)
    old_end = h.arrival_clock(symbol_end(old.start, large, old_symbols - 1))
    gap_seen = h.arrival_clock(new.start) - old_end
    training_end = h.arrival_clock(new.start + 2 * n_new - 1)
    ces1 = probe.clock_of(new.start + 2 * n_new + cp - 4)
    deadline = acquisition_limit(small)
    old_last = probe.clock_of(receiver.frame_first(old.start, large, old_symbols + 1))
    latencies = []
    for record in tb.decoder.records:
        if record.header["burst_id"] == new.burst_id and not record.header["abort"]:
            d = record.header["symbol"]
            latencies.append(round((record.time_ns - h.origin_ns) / CLOCK_NS) - h.arrival_clock(symbol_end(new.start, small, d)))
    tb.log.info("R2 %s: gap at the ports %d clocks (G_min %d), new CES1 request %s clocks after its last training sample (deadline %d)",
                case, gap_seen, g_min, None if ces1 is None else ces1 - training_end, deadline)
    tb.log.info("R2 %s: the old burst's last frame requested %s clocks after its last sample",
                case, None if old_last is None else old_last - old_end)
    tb.log.info("R2 %s: new burst latencies %s, bound %d", case, latencies, bound)
    tb.log.info("R2 %s: frame requests near the old burst's last sample (clock after it, first sample): %s",
                case, [(c - old_end, t) for c, t in probe.requests if c >= old_end - 20_000])
    tb.log.info("R2 %s: %d of %d symbols over the bound, worst %s", case, sum(1 for x in latencies if x > bound),
                len(latencies), max(latencies, default=None))
    h.finish(allow_latency=short_gap is not None)


@cocotb.test()
async def r2_minimum_gap(dut):
    """R2: a smaller burst G_min after a full-load 2048-point burst, every symbol inside the latency bound."""
    await large_to_small(dut, os.environ.get("HM_R2_CASE", "n128_after_s16"))


@cocotb.test()
async def r2_short_gap(dut):
    """R2: the same below G_min, every record still correct and leaving exactly once, only later."""
    await large_to_small(dut, os.environ.get("HM_R2_CASE", "n128_after_s16"), int(os.environ.get("HM_R2_GAP", "2224")))


@cocotb.test()
async def r3_preempt_after_boundary(dut):
    """R3: a 2048-point burst cut just after a symbol boundary; the new CES1 meets A_max."""
    tb, h = await bench(dut, seed=53)
    cfg = full_load_config(11, 128, tag=0x30, num_symbols=5)
    await h.start(cfg)
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    probe = RequestProbe(h)
    cocotb.start_soon(probe.run())
    n_fft, cp = 2048, 128
    boundary = 1
    delays = [3]
    for delay in delays:
        one = h.burst_chunk([cfg], tail=0)
        two = h.burst_chunk([cfg], lead=0)
        cut = symbol_end(one.bursts[0].start, cfg, boundary) + 1 + delay
        re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
        im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
        stream = stimulus.Stream(re, im, [one.bursts[0], stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)])
        first = h.send_stream(stream, cfg["sample_period"])
        old, new = h.plan(stream, first)
        old.kept = kept_symbols(old.start, cfg, new.start)
        old.slot = new.slot = h.slot
        tb.log.info("R3: new burst %d vectors after the end of data symbol %d, old burst keeps %d symbols", delay + 1, boundary, old.kept)
        await h.drain()
        await h.wait_complete([old, new], 200_000)

        # Check the new burst's CES1 request against the acquisition deadline
        training_end = h.arrival_clock(new.start + 2 * n_fft - 1)
        ces1 = probe.clock_of(new.start + 2 * n_fft + cp - 4)
        deadline = acquisition_limit(cfg)
        waited = None if ces1 is None else ces1 - training_end
        tb.log.info("R3: new CES1 request %s clocks after its last training sample, deadline %d; abort records %s; %d records beyond the cut",
                    waited, deadline, [(a["symbol"], a["none_valid"]) for a in old.aborts], old.beyond)
        old_ces1 = probe.clock_of(old.start + 2 * n_fft + cp - 4)
        old_training = h.arrival_clock(old.start + 2 * n_fft - 1)
        tb.log.info("R3: the first burst's own CES1 request %s clocks after its last training sample; requests %s",
                    None if old_ces1 is None else old_ces1 - old_training,
                    [(c - training_end, t) for c, t in probe.requests if c >= old_training])
        if waited is None or waited > deadline:
            h.board.error(f"R3: new burst's CES1 request {waited} clocks after training, deadline {deadline}")
        h.expected.update(CNT_BURSTS=h.expected["CNT_BURSTS"] + 2, CNT_ABORTS=h.expected["CNT_ABORTS"] + 1)
        h.expected["CNT_DROPPED_SYMBOLS"] += cfg["num_symbols"] - old.kept
        await h.check_counters("R3")
        await h.check_last_burst(new, "R3")
        await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT"), "R3")
    h.finish()


def clip_samples(stream, antenna, first, count):
    """Drive `count` samples of one antenna to full scale from vector `first` of the stream."""
    stream.re[antenna][first : first + count] = 2047
    stream.im[antenna][first : first + count] = 2047


def short_plateau_stream(rng, num_antennas, n_fft, extra=76, lead=600, tail=600, level=300.0):
    """Noise with an inverse-repeat pattern n_fft + extra vectors long at the same power."""
    total = lead + n_fft + extra + tail
    half = n_fft // 2
    noise = (rng.normal(size=(num_antennas, total)) + 1j * rng.normal(size=(num_antennas, total))) * level
    segment = (rng.normal(size=(num_antennas, half)) + 1j * rng.normal(size=(num_antennas, half))) * level
    for i in range(n_fft + extra):
        noise[:, lead + i] = segment[:, i % half] * (-1) ** (i // half)
    re = [np.clip(np.round(noise[a].real), -2048, 2047).astype(np.int64) for a in range(num_antennas)]
    im = [np.clip(np.round(noise[a].imag), -2048, 2047).astype(np.int64) for a in range(num_antennas)]
    return re, im


async def status_bits(tb):
    status = await hm_regs.read(tb, "STATUS")
    return hm_regs.field(status, 20, 4), hm_regs.field(status, 24, 4)


@cocotb.test()
async def antenna_drop(dut):
    """S1: each antenna dropped by a stall and by clipping, in mid-burst and between bursts."""
    antennas = [int(a) for a in os.environ.get("HM_DROP_ANTENNAS", "0 1 2 3").split()]
    tb, h = await bench(dut, seed=61 + antennas[0])
    cfg = full_load_config(7, 16, tag=0x40, num_symbols=4, occ_half=52, pairs=4)
    await h.start(cfg)
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    n_fft, cp, period = 128, 16, cfg["sample_period"]
    symbol = n_fft + cp
    timeout = 256
    for antenna in antennas:
        # Follow every drop with a burst that must use the antenna again
        for case in ("stall in burst", "clip between bursts", "stall between bursts", "clip in burst", "clean"):
            stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=200)
            start = stream.bursts[0].start
            data = start + 2 * n_fft + 2 * symbol
            holds, skips = {}, {}
            drop_symbol = None
            if case == "stall in burst":
                # Stop the ADC for three symbols from the middle of data symbol 1
                begin, count = data + symbol + symbol // 2, 3 * symbol
                holds[antenna] = [(begin, count * period)]
                skips[antenna] = [(begin, count)]
                edge = 1 + (symbol // 2 + timeout // period) // symbol
                drop_symbol = edge + 1
            elif case == "stall between bursts":
                begin = start - 150
                count = stream.length - begin - 40
                holds[antenna] = [(begin, count * period)]
                skips[antenna] = [(begin, count)]
                drop_symbol = 0
            elif case == "clip in burst":
                clip_samples(stream, antenna, data + symbol + symbol // 2, 24)
                drop_symbol = 2
            elif case == "clip between bursts":
                clip_samples(stream, antenna, start - 120, 24)
            first = h.send_stream(stream, period, holds=holds, skips=skips)
            (item,) = h.plan(stream, first, latency_checked=False)
            # At full load frames are requested behind the acquisition backlog, so the
            # frames of the drop symbol and of earlier ones may come after the drop
            item.ant_drop = () if drop_symbol is None else (drop_symbol,)
            item.drop_edges = tuple(range(drop_symbol)) if case.endswith("in burst") else ()
            item.slot = h.slot

            # Look at the live flags in the middle of the burst's last symbol
            await h.wait_vector(first + start + 2 * n_fft + 5 * symbol + symbol // 2)
            dropped, stalled = await status_bits(tb)
            await h.drain()
            await h.wait_complete([item], 40_000)
            label = f"antenna {antenna}, {case}"
            want_dropped = 0 if drop_symbol is None else 1 << antenna
            want_stalled = (1 << antenna) if case.startswith("stall") else 0
            flags = [r.header["ant_drop"] for r in tb.decoder.records if r.header["burst_id"] == item.burst_id]
            tb.log.info("%s: ANT_DROPPED 0x%x ANT_STALLED 0x%x late in the burst, record flags %s", label, dropped, stalled, flags)
            if dropped != want_dropped or stalled != want_stalled:
                h.board.error(f"{label}: ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x}, expected 0x{want_dropped:x} 0x{want_stalled:x}")

            # Check the counters and interrupt, and that the flags clear once the burst is over
            await ClockCycles(dut.clk, 400)
            h.expected["CNT_BURSTS"] += 1
            h.expected["CNT_ANT_DROPS"] += 0 if drop_symbol is None else 1
            await h.check_counters(label)
            result = await hm_regs.read(tb, "LB_RESULT")
            if hm_regs.field(result, 20, 1) != int(drop_symbol is not None) or hm_regs.field(result, 16, 3):
                h.board.error(f"{label}: LB_RESULT 0x{result:08x}")
            expected_irq = irq_mask("BURST_ADMITTED", "BURST_DONE")
            expected_irq |= 0 if drop_symbol is None else irq_mask("ANT_DROP")
            await h.check_irq(expected_irq, label)
            dropped, stalled = await status_bits(tb)
            if dropped or stalled:
                h.board.error(f"{label}: ANT_DROPPED 0x{dropped:x} ANT_STALLED 0x{stalled:x} after the burst")
    h.finish()


async def first_status_change(tb, lsb, width, want, limit):
    """Poll STATUS back to back; return the clock at which the field first reads `want`, or None."""
    harness = tb.scoreboard
    end = harness.now() + limit
    while harness.now() < end:
        if hm_regs.field(await hm_regs.read(tb, "STATUS"), lsb, width) == want:
            return harness.now()
    return None


@cocotb.test()
async def timeouts(dut):
    """Stall and burst timeouts fire at their programmed counts, with cut cause, counters and interrupts."""
    tb, h = await bench(dut, seed=71)
    cfg = full_load_config(7, 16, tag=0x50, num_symbols=6, occ_half=52, pairs=4)
    await h.start(cfg)
    await h.check_irq(irq_mask("COMMIT_APPLIED"), "first commit")
    n_fft, period = 128, cfg["sample_period"]
    symbol = n_fft + cfg["cp_len"]

    # Burst timeout: every source stops inside the prefix of data symbol 3, before
    # its frame can start. This part runs first, because a stall loses samples and
    # the vector count of the test no longer matches the time index afterwards.
    timeout = 3000
    await hm_regs.write(tb, "BURST_TIMEOUT", timeout)
    for inside_frame in (False, True):
        stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)
        start = stream.bursts[0].start
        stop = start + 2 * n_fft + 5 * symbol + (cfg["cp_len"] - 8 if not inside_frame else cfg["cp_len"] + 24)
        stream = stimulus.Stream([r[:stop] for r in stream.re], [i[:stop] for i in stream.im], stream.bursts)
        first = h.send_stream(stream, period)
        (item,) = h.plan(stream, first)
        item.slot = h.slot
        item.kept = 3
        tb.idle_allowed = True
        await h.wait_vector(first + stop - 1)
        while h.arrival_clock(first + stop - 1) is None:
            await RisingEdge(dut.clk)
        last = h.arrival_clock(first + stop - 1)
        fell = await first_status_change(tb, 19, 1, 0, timeout + 2000)
        waited = None if fell is None else fell - last
        await h.wait_complete([item], 40_000)
        tb.idle_allowed = False
        label = "input stopped inside a frame" if inside_frame else "burst timeout"
        tb.log.info("%s: STREAMING fell %s clocks after the last sample, timeout %d", label, waited, timeout)

        # A frame that reads a vector not yet written is an overflow, which cuts the burst first
        if inside_frame:
            cause = CAUSE["overflow"]
            h.expected["CNT_OVERFLOWS"] += 1
            irq = irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT", "OVERFLOW")
            if waited is None or waited > timeout:
                h.board.error(f"{label}: STREAMING fell after {waited} clocks")
        else:
            cause = CAUSE["timeout"]
            irq = irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT")
            if waited is None or not timeout <= waited <= timeout + 16:
                h.board.error(f"{label}: STREAMING fell after {waited} clocks")
        h.expected.update(CNT_BURSTS=h.expected["CNT_BURSTS"] + 1, CNT_ABORTS=h.expected["CNT_ABORTS"] + 1)
        h.expected["CNT_DROPPED_SYMBOLS"] += cfg["num_symbols"] - item.kept
        await h.check_counters(label)
        await h.check_last_burst(item, label, cause=cause)
        await h.check_irq(irq, label)

    # Pause every source in a prefix for longer than the timeout above with BURST_TIMEOUT 0,
    # which turns the timeout off, so the burst must finish whole
    await hm_regs.write(tb, "BURST_TIMEOUT", 0)
    stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=200)
    start_pause = stream.bursts[0].start + 2 * n_fft + 5 * symbol + cfg["cp_len"] - 8
    pause = 3 * timeout
    first = h.send_stream(stream, period, holds={a: [(start_pause, pause)] for a in range(tb.num_antennas)})
    (item,) = h.plan(stream, first, latency_checked=False)
    item.slot = h.slot
    tb.idle_allowed = True
    await h.drain()
    await h.wait_complete([item], 40_000)
    tb.idle_allowed = False
    tb.log.info("BURST_TIMEOUT 0: the input paused for %d clocks in a prefix, %d of %d records left",
                pause, len(item.symbols), cfg["num_symbols"])
    h.expected["CNT_BURSTS"] += 1
    await h.check_counters("burst timeout off")
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE"), "burst timeout off")
    await hm_regs.write(tb, "BURST_TIMEOUT", 65536)

    # Stall timeout outside bursts: ANT_STALLED rises the programmed count after the antenna stops
    for antenna, timeout in ((1, 40), (3, 200)):
        await hm_regs.write(tb, "DROP", timeout | 8 << 16)
        re, im = h.noise(600)
        begin = 200
        h.chunk_first = h.send(re, im, period, holds={antenna: [(begin, 300 * period)]}, skips={antenna: [(begin, 300)]})
        stopped = h.chunk_clock + begin * period
        await ClockCycles(dut.clk, begin * period - 4)
        seen = await first_status_change(tb, 24 + antenna, 1, 1, 4 * timeout + 400)
        waited = None if seen is None else seen - stopped
        tb.log.info("stall timeout %d on antenna %d: ANT_STALLED rose %s clocks after the antenna stopped", timeout, antenna, waited)
        if waited is None or not timeout <= waited <= timeout + period + 12:
            h.board.error(f"stall timeout {timeout}: ANT_STALLED after {waited} clocks")
        await h.drain()
        await ClockCycles(dut.clk, 300)
        stalled = hm_regs.field(await hm_regs.read(tb, "STATUS"), 24, 4)
        if stalled:
            h.board.error(f"stall timeout {timeout}: ANT_STALLED 0x{stalled:x} after the antenna flows again")
    await h.check_counters("stall outside bursts")
    await h.check_irq(0, "stall outside bursts")
    await hm_regs.write(tb, "DROP", 256 | 8 << 16)

    # Time the drop and the stall timeout inside a burst. A late antenna is dropped at
    # its first missed vector and reported as stalled at the timeout.
    timeout = 100
    await hm_regs.write(tb, "DROP", timeout | 8 << 16)
    stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=200)
    start = stream.bursts[0].start
    begin = start + 2 * n_fft + 3 * symbol + 40
    count = stream.length - begin - 40
    first = h.send_stream(stream, period, holds={2: [(begin, count * period)]}, skips={2: [(begin, count)]})
    (item,) = h.plan(stream, first, latency_checked=False)
    item.slot = h.slot
    item.ant_drop = None
    stopped = h.chunk_clock + begin * period
    await ClockCycles(dut.clk, begin * period - 4)
    seen = await first_status_change(tb, 22, 1, 1, 4 * timeout + 400)
    waited = None if seen is None else seen - stopped
    stalled = hm_regs.field(await hm_regs.read(tb, "STATUS"), 24, 4)
    tb.log.info("stall timeout %d in a burst: ANT_DROPPED rose %s clocks after antenna 2 stopped, ANT_STALLED 0x%x",
                timeout, waited, stalled)
    if waited is None or not 0 <= waited <= period + 12 or stalled:
        h.board.error(f"stall timeout {timeout} in a burst: ANT_DROPPED after {waited} clocks, ANT_STALLED 0x{stalled:x}")
    seen = await first_status_change(tb, 26, 1, 1, 4 * timeout + 400)
    waited = None if seen is None else seen - stopped
    tb.log.info("stall timeout %d in a burst: ANT_STALLED rose %s clocks after antenna 2 stopped", timeout, waited)
    if waited is None or not timeout <= waited <= timeout + period + 12:
        h.board.error(f"stall timeout {timeout} in a burst: ANT_STALLED after {waited} clocks")
    await h.drain()
    await h.wait_complete([item], 40_000)
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += 1
    h.expected["CNT_ANT_DROPS"] += 1
    await h.check_counters("stall in a burst")
    result = await hm_regs.read(tb, "LB_RESULT")
    if result & 0xFFFFFF != cfg["num_symbols"] | 1 << 20 | 1 << 21:
        h.board.error(f"stall in a burst: LB_RESULT 0x{result:08x}")
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "ANT_DROP"), "stall in a burst")
    await hm_regs.write(tb, "DROP", 256 | 8 << 16)

    # Antenna loss: antenna 1 stalls and antenna 0 clips in a two-antenna burst, which cuts it
    pair = full_load_config(7, 16, tag=0x51, num_symbols=6, occ_half=52, pairs=4, ant_mask=0x3)
    assert await hm_regs.configure(tb, pair) == 0
    h.slot = await h.active_slot()
    stream = h.burst_chunk([pair], lead=2 * n_fft + 200, tail=200)
    start = stream.bursts[0].start
    data = start + 2 * n_fft + 2 * symbol
    stall_at = data + symbol // 4
    clip_samples(stream, 0, data + 3 * symbol + symbol // 2, 24)
    first = h.send_stream(stream, period, holds={1: [(stall_at, (stream.length - stall_at - 20) * period)]},
                          skips={1: [(stall_at, stream.length - stall_at - 20)]})
    (item,) = h.plan(stream, first, latency_checked=False)
    item.slot = h.slot
    item.kept = 3
    item.ant_drop = (1,)
    item.drop_edges = (0, 1)
    await h.drain()
    await h.wait_complete([item], 40_000)
    await ClockCycles(dut.clk, 400)
    h.expected.update(CNT_BURSTS=h.expected["CNT_BURSTS"] + 1, CNT_ABORTS=h.expected["CNT_ABORTS"] + 1)
    h.expected["CNT_DROPPED_SYMBOLS"] += pair["num_symbols"] - item.kept
    h.expected["CNT_ANT_DROPS"] += 2
    h.expected["CNT_REJECTS"] += 0
    await h.check_counters("antenna loss")
    result = await hm_regs.read(tb, "LB_RESULT")
    want = item.kept | CAUSE["antennas"] << 16 | 1 << 20 | 1 << 21
    tb.log.info("antenna loss: LB_RESULT 0x%08x, abort records %s", result, [(a["symbol"], a["none_valid"]) for a in item.aborts])
    if result & 0xFFFFFF != want:
        h.board.error(f"antenna loss: LB_RESULT 0x{result:08x}, expected 0x{want:06x} in bits 23:0")
    await h.check_irq(irq_mask("COMMIT_APPLIED", "BURST_ADMITTED", "BURST_DONE", "BURST_ABORT", "ANT_DROP"), "antenna loss")
    tb.log.info("timeouts: the replay timeout runs in the block-mode replay tests")
    h.finish()


def held_off():
    while True:
        yield True


@cocotb.test()
async def interrupt_causes(dut):
    """Every interrupt cause is raised, masked and cleared, and every counter follows its events."""
    tb, h = await bench(dut, seed=81, watchdog_cycles=1_000_000)
    cfg = full_load_config(7, 16, tag=0x60, num_symbols=3, occ_half=52, pairs=4)
    await h.start(cfg)
    await hm_regs.write(tb, "IRQ_ENABLE", 0)
    await hm_regs.write(tb, "IRQ_STATUS", IRQ_ALL)
    n_fft, period = 128, cfg["sample_period"]
    raised = set()

    async def burst(config=None, plan=True, **kwargs):
        config = config or cfg
        stream = h.burst_chunk([config], lead=2 * n_fft + 200, tail=200)
        first = h.send_stream(stream, period)
        items = h.plan(stream, first, **kwargs) if plan else []
        for item in items:
            item.slot = h.slot
        await h.drain()
        if items:
            await h.wait_complete(items, 60_000)
        await ClockCycles(dut.clk, 300)
        return stream, items

    async def observe(names, label):
        """Check each bit with its enable clear, set and cleared again, then W1C it."""
        bits = irq_mask(*names)
        pending = await hm_regs.read(tb, "IRQ_STATUS")
        if pending & bits != bits:
            h.board.error(f"{label}: IRQ_STATUS 0x{pending:03x} lacks 0x{bits:03x}")
        await hm_regs.write(tb, "IRQ_STATUS", pending & ~bits)
        for name in names:
            bit = irq_mask(name)
            await ClockCycles(dut.clk, IRQ_SETTLE)
            masked = int(dut.irq.value)
            await hm_regs.write(tb, "IRQ_ENABLE", bit)
            await ClockCycles(dut.clk, IRQ_SETTLE)
            enabled = int(dut.irq.value)
            await hm_regs.write(tb, "IRQ_ENABLE", IRQ_ALL & ~bits)
            await ClockCycles(dut.clk, IRQ_SETTLE)
            others = int(dut.irq.value)
            await hm_regs.write(tb, "IRQ_ENABLE", bit)
            await hm_regs.write(tb, "IRQ_STATUS", bit)
            await ClockCycles(dut.clk, IRQ_SETTLE)
            cleared = int(dut.irq.value)
            left = await hm_regs.read(tb, "IRQ_STATUS") & bit
            await hm_regs.write(tb, "IRQ_ENABLE", 0)
            tb.log.info("%s: %s raised; irq masked %d, enabled %d, other enables %d, after W1C %d", label, name, masked, enabled, others, cleared)
            if (masked, enabled, others, cleared, left) != (0, 1, 0, 0, 0):
                h.board.error(f"{label}: {name} gives irq masked {masked}, enabled {enabled}, other enables {others}, after W1C {cleared}, bit left {left}")
            raised.add(name)
        await h.check_counters(label)

    # Commits
    assert await hm_regs.configure(tb, dict(cfg, tag=0x61)) == 0
    cfg = dict(cfg, tag=0x61)
    h.slot = await h.active_slot()
    await observe(["COMMIT_APPLIED"], "legal commit")
    bad = dict(cfg, smooth_span=2)
    assert await hm_regs.configure(tb, bad, wait=False) == validate(bad, BUILD)
    h.expected["CNT_REJECTS"] += 1
    await observe(["COMMIT_REJECTED"], "illegal commit")

    # A whole burst
    await burst()
    h.expected["CNT_BURSTS"] += 1
    await observe(["BURST_ADMITTED", "BURST_DONE"], "burst")

    # A lock threshold above every metric drops the candidate
    await hm_regs.write(tb, "ACQ_LOCK", 0xFFFF)
    await burst(plan=False)
    await hm_regs.write(tb, "ACQ_LOCK", 0x4000)
    h.expected["CNT_MISSING_LOCKS"] += 1
    await observe(["MISSING_LOCK"], "missing lock")

    # An inverse-repeat pattern N + 76 vectors long in noise of its own power ends its plateau short of 84 vectors
    long_plateau = dict(cfg, tag=0x62, det_plateau=21)
    assert await hm_regs.configure(tb, long_plateau) == 0
    await hm_regs.write(tb, "IRQ_STATUS", IRQ_ALL)
    re, im = short_plateau_stream(tb.rng, tb.num_antennas, n_fft)
    h.send(re, im, period)
    await h.drain()
    await ClockCycles(dut.clk, 300)
    h.expected["CNT_FALSE_ALARMS"] += 1
    await observe(["FALSE_ALARM"], "false alarm")
    assert await hm_regs.configure(tb, cfg) == 0
    h.slot = await h.active_slot()

    # Clipping one antenna drops it
    stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=200)
    clip_samples(stream, 2, stream.bursts[0].start + 2 * n_fft + 2 * 144 + 50, 24)
    first = h.send_stream(stream, period)
    # Leave the record flags to test_antenna_drop, which checks them exactly
    (item,) = h.plan(stream, first, latency_checked=False)
    item.ant_drop = None
    item.slot = h.slot
    await h.drain()
    await h.wait_complete([item], 40_000)
    await ClockCycles(dut.clk, 300)
    h.expected["CNT_BURSTS"] += 1
    h.expected["CNT_ANT_DROPS"] += 1
    await observe(["ANT_DROP"], "clipped antenna")

    # A burst that cuts in on another
    one = h.burst_chunk([cfg], tail=0)
    two = h.burst_chunk([cfg], lead=0)
    cut = symbol_end(one.bursts[0].start, cfg, 0) + 20
    re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
    im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
    stream = stimulus.Stream(re, im, [one.bursts[0], stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)])
    first = h.send_stream(stream, period)
    old, new = h.plan(stream, first)
    old.kept = kept_symbols(old.start, cfg, new.start)
    old.slot = new.slot = h.slot
    await h.drain()
    await h.wait_complete([old, new], 60_000)
    h.expected.update(CNT_BURSTS=h.expected["CNT_BURSTS"] + 2, CNT_ABORTS=h.expected["CNT_ABORTS"] + 1)
    h.expected["CNT_DROPPED_SYMBOLS"] += cfg["num_symbols"] - old.kept
    await observe(["BURST_ABORT"], "preemption")

    # Holding the LLR output off overflows the input ring
    long_burst = dict(cfg, tag=0x63, num_symbols=48)
    assert await hm_regs.configure(tb, long_burst) == 0
    h.slot = await h.active_slot()
    tb.sink.set_pause_generator(held_off())
    tb.idle_allowed = True
    stream = h.burst_chunk([long_burst], lead=2 * n_fft + 200, tail=200)
    first = h.send_stream(stream, period)
    (item,) = h.plan(stream, first, latency_checked=False, kept=-1)
    item.slot = h.slot
    await h.drain()
    await ClockCycles(dut.clk, 2000)
    tb.set_backpressure("none")
    await h.wait_complete([item], 100_000)
    tb.idle_allowed = False
    await ClockCycles(dut.clk, 300)
    tb.log.info("overflow: the burst kept %s of %d symbols, %d records beyond the cut", item.kept, long_burst["num_symbols"], item.beyond)
    h.expected.update(CNT_BURSTS=h.expected["CNT_BURSTS"] + 1, CNT_ABORTS=h.expected["CNT_ABORTS"] + 1,
                      CNT_OVERFLOWS=h.expected["CNT_OVERFLOWS"] + 1)
    if item.kept is not None and item.kept >= 0:
        h.expected["CNT_DROPPED_SYMBOLS"] += long_burst["num_symbols"] - item.kept
    result = await hm_regs.read(tb, "LB_RESULT")
    if hm_regs.field(result, 16, 3) != CAUSE["overflow"]:
        h.board.error(f"overflow: LB_RESULT 0x{result:08x} does not name the overflow")
    await observe(["OVERFLOW", "BURST_ABORT"], "overflow")

    # Send two block-mode bursts that each need more than half the store. The first is
    # stored, and the second, admitted while the first is held, falls back.
    block = dict(cfg, tag=0x64, block_mode=1, ant_mask=0x3 if BUILD == 0 else 0x1, num_symbols=40 if BUILD == 0 else 10)
    assert validate(block, BUILD) == 0
    assert await hm_regs.configure(tb, block) == 0
    h.slot = await h.active_slot()
    stream = h.burst_chunk([block, block], gap=200, lead=2 * n_fft + 200, tail=200)
    first = h.send_stream(stream, period)
    stored, fallen = h.plan(stream, first)
    stored.slot = fallen.slot = h.slot
    await h.drain()
    await h.wait_complete([stored, fallen], 200_000)
    await ClockCycles(dut.clk, 300)
    tb.log.info("block mode: fallback flags of the two bursts %s and %s", stored.fallback, fallen.fallback)
    if (stored.fallback, fallen.fallback) != (0, 1):
        h.board.error(f"block mode: fallback flags {stored.fallback} and {fallen.fallback}, expected 0 and 1")
    h.expected["CNT_BURSTS"] += 2
    await observe(["FALLBACK"], "block mode")

    # CLEAR zeroes every counter
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_CLEAR)
    h.expected = dict.fromkeys(COUNTERS, 0)
    await h.check_counters("after CLEAR")
    missing = set(IRQ_BITS) - raised
    tb.log.info("interrupt causes raised: %d of %d", len(raised), len(IRQ_BITS))
    assert not missing, f"causes never raised: {sorted(missing)}"

    # Report the latency without failing on it, because target 4 and R2 own that check
    h.finish(allow_latency=True)
    for text in h.board.latency_failures:
        tb.log.warning("over the latency bound: %s", text)


# Clocks from the port transfer that completes a vector to the candidate at hm_ctrl
CANDIDATE_LATENCY = 35


def model_candidate(cfg, stream, num_antennas):
    """Vector of the model detector's candidate in `stream`, with the detector's blind 2N vectors in front."""
    lead = 2 * airif.fft_size(cfg)
    re = [np.concatenate([np.zeros(lead, dtype=np.int64), r]) for r in stream.re]
    im = [np.concatenate([np.zeros(lead, dtype=np.int64), i]) for i in stream.im]
    traces = receiver.Receiver(receiver.Options(num_antennas=num_antennas)).front_end(re, im, [(0, cfg)])[0]
    return traces[0].candidate.time - lead if traces else None


@cocotb.test()
async def corner_cases(dut):
    """Commits one cycle before a candidate, training blocks cut off, and offsets midway and at the edge."""
    tb, h = await bench(dut, seed=91)
    rng = tb.rng
    old = full_load_config(8, 32, tag=0x70, num_symbols=3, occ_half=100, pairs=6)
    await h.start(old)
    repeats = 4 if FULL else 2

    # Measure the clocks from a write call to the end of its access phase
    called = tb.cycle
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    await ClockCycles(dut.clk, 4)
    write_lead = tb.commit_cycles[-1] - called
    assert await hm_regs.commit_result(tb) == 0
    h.slot = await h.active_slot()

    # A commit one cycle before the candidate waits for the burst's end
    tag = 0x71
    for number in range(repeats):
        new = dict(old, tag=tag, modulation=int(rng.integers(0, 5)), track_period=int(rng.integers(2, 9)))
        tag += 1
        await hm_regs.write_shadow(tb, new)
        stream = h.burst_chunk([old], lead=int(rng.integers(2 * 256 + 100, 2 * 256 + 900)), tail=200)
        candidate = model_candidate(old, stream, tb.num_antennas)
        assert candidate is not None, "the model finds no candidate"
        first = h.send_stream(stream, old["sample_period"])
        (item,) = h.plan(stream, first)
        item.slot = h.slot
        await h.wait_vector(first + candidate - 8)
        while h.arrival_clock(first + candidate) is None:
            await RisingEdge(dut.clk)
        predicted = h.arrival_clock(first + candidate) + CANDIDATE_LATENCY
        landed = await hm_regs.commit_at(tb, predicted - 1, write_lead)
        assert await hm_regs.commit_result(tb) == 0
        await h.drain()
        await h.wait_complete([item], 40_000)
        tb.log.info("commit ended %s clocks from the predicted candidate, burst left under tag 0x%02x",
                    None if landed is None else landed - predicted, old["tag"])
        h.slot = await h.active_slot()
        old = new
    stream = h.burst_chunk([old], tail=200)
    first = h.send_stream(stream, old["sample_period"])
    (item,) = h.plan(stream, first)
    item.slot = h.slot
    await h.drain()
    await h.wait_complete([item], 40_000)

    # A training block cut off by a new burst at a random point
    n_fft = airif.fft_size(old)
    for number in range(repeats):
        one = h.burst_chunk([old], tail=0)
        two = h.burst_chunk([old], lead=0)
        cut = one.bursts[0].start + int(rng.integers(n_fft // 2, 2 * n_fft))
        re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
        im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
        stream = stimulus.Stream(re, im, [one.bursts[0], stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)])
        first = h.send_stream(stream, old["sample_period"])
        cut_off, whole = h.plan(stream, first)
        cut_off.optional = True
        cut_off.kept = 0
        cut_off.slot = whole.slot = h.slot
        await h.drain()
        await h.wait_complete([whole], 40_000)
        tb.log.info("training block cut %d vectors in: %s", cut - one.bursts[0].start,
                    "the cut-off burst was admitted and closed" if cut_off.burst_id is not None else "the cut-off burst was not admitted")
        await h.check_last_burst(whole, "training block cut off")

    # Offsets midway between grid points and at the edge of the guaranteed range
    for number in range(repeats // 2):
        for log2 in (7, 9):
            cfg = full_load_config(log2, (1 << log2) // 8, tag=tag, num_symbols=2)
            tag += 1
            assert await hm_regs.configure(tb, cfg) == 0
            h.slot = await h.active_slot()
            quarter = (1 << log2) // 4
            for epsilon in (int(rng.integers(-2 * quarter, 2 * quarter)) / 2 + 0.25, rng.choice((-1, 1)) * (quarter - 0.5)):
                scenario = channel.Scenario(epsilon=float(epsilon), snr_db=SNR_DB)
                stream = h.burst_chunk([cfg], [scenario], lead=2 * (1 << log2) + int(rng.integers(100, 900)), tail=200)
                first = h.send_stream(stream, cfg["sample_period"])
                (item,) = h.plan(stream, first)
                item.slot = h.slot
                await h.drain()
                await h.wait_complete([item], 40_000)
                await h.check_last_burst(item, f"offset {epsilon:+.2f} at N={1 << log2}")
                tb.log.info("offset %+.2f at N=%d: burst %s", epsilon, 1 << log2, "left whole" if item.complete else "incomplete")
    h.finish()


def agc_codes(re, im, target, steps, windows_per_step):
    """Distinct gain codes for noise that raises no candidate, with STEP changed every few windows."""
    y_re, y_im = ingress.condition(re, im, list(range(len(re))), 4)
    powers = np.array([ingress.power_windows(r, i) for r, i in zip(y_re, y_im)])
    code = ingress.AGC_RESET
    codes = [code]
    for window in range(powers.shape[1]):
        step = steps[min(window // windows_per_step, len(steps) - 1)]
        change = ingress.agc_step(ingress.AGC_RESET, int(powers[:, window].max()), target) - ingress.AGC_RESET
        code = min(max(code + max(-step, min(step, change)), 0), ingress.AGC_MAX)
        if code != codes[-1]:
            codes.append(code)
    return codes


@cocotb.test()
async def agc_loop(dut):
    """The gain code follows the model's AGC rule, with the STEP field limiting every change."""
    tb = Testbench(dut, build=BUILD, seed=95)
    await tb.start()
    seen = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            value = int(dut.agc_gain.value)
            if not seen or seen[-1] != value:
                seen.append(value)

    cocotb.start_soon(watch())
    target = 0x1000
    levels = (1.0, 0.5, 0.35, 0.25, 0.1)
    windows = 6
    steps = (1, 2, 4, 3)
    sent_re = [[] for _ in range(tb.num_antennas)]
    sent_im = [[] for _ in range(tb.num_antennas)]
    readings = []
    for step in steps:
        # Change STEP only while no sample flows, so that every window has one STEP
        await hm_regs.write(tb, "AGC", target | step << 16 | 1 << 31)
        tb.log.info("AGC STEP %d, gain code %d", step, int(dut.agc_gain.value))
        for level in levels:
            for a in range(tb.num_antennas):
                x = channel.awgn(np.zeros(windows * ingress.POWER_WINDOW, dtype=complex), 0.0, tb.rng) * level
                re, im = channel.adc(x)
                sent_re[a].append(re)
                sent_im[a].append(im)
                tb.sources[a].set_pause_generator(paced(4))
                tb.sources[a].send_nowait(AxiStreamFrame([channel.pack_sample(r, i) for r, i in zip(re, im)]))
            await tb.drain_inputs()
            await ClockCycles(dut.clk, 64)

            # Read the window powers and clip counters once every level has ended its windows
            powers = [await hm_regs.read(tb, f"ANT_POWER{a}") for a in range(4)]
            clips = [await hm_regs.read(tb, f"CNT_CLIPS{a}") for a in range(4)]
            readings.append((sum(len(x) for x in sent_re[0]), powers, clips))
    expected = agc_codes([np.concatenate(v) for v in sent_re], [np.concatenate(v) for v in sent_im],
                         target, steps, len(levels) * windows)

    # Clear ENABLE and send a level that would lower the code, which must hold
    changes = len(seen)
    await hm_regs.write(tb, "AGC", target | 4 << 16)
    for a in range(tb.num_antennas):
        x = channel.awgn(np.zeros(windows * ingress.POWER_WINDOW, dtype=complex), 0.0, tb.rng)
        re, im = channel.adc(x)
        sent_re[a].append(re)
        sent_im[a].append(im)
        tb.sources[a].send_nowait(AxiStreamFrame([channel.pack_sample(r, i) for r, i in zip(re, im)]))
    await tb.drain_inputs()
    await ClockCycles(dut.clk, 64)
    powers = [await hm_regs.read(tb, f"ANT_POWER{a}") for a in range(4)]
    clips = [await hm_regs.read(tb, f"CNT_CLIPS{a}") for a in range(4)]
    readings.append((sum(len(x) for x in sent_re[0]), powers, clips))
    tb.log.info("AGC ENABLE clear: gain code %d, %d changes while clear", int(dut.agc_gain.value), len(seen) - changes)
    tb.log.info("AGC codes seen  %s", seen)
    tb.log.info("AGC codes model %s", expected)

    # Compare ANT_POWER and CNT_CLIPS after every level with the ingress model over everything sent
    all_re = [np.concatenate(v) for v in sent_re]
    all_im = [np.concatenate(v) for v in sent_im]
    y_re, y_im = ingress.condition(all_re, all_im, list(range(tb.num_antennas)), 4)
    windows = np.array([ingress.power_windows(r, i) for r, i in zip(y_re, y_im)])
    flags = [ingress.clipped(r) | ingress.clipped(i) for r, i in zip(all_re, all_im)]
    wrong = []
    for count, powers, clips in readings:
        want_power = [int(windows[a, count // ingress.POWER_WINDOW - 1]) if a < tb.num_antennas else 0 for a in range(4)]
        want_clips = [int(np.count_nonzero(flags[a][:count])) if a < tb.num_antennas else 0 for a in range(4)]
        tb.log.info("after %d vectors: ANT_POWER %s (model %s), CNT_CLIPS %s (model %s)", count, powers, want_power, clips, want_clips)
        if powers != want_power or clips != want_clips:
            wrong.append(count)
    assert seen[:changes] == expected, "the gain code does not follow the AGC rule with its STEP limit"
    assert len(seen) == changes, "the gain code changed while AGC.ENABLE was clear"
    assert not wrong, f"ANT_POWER or CNT_CLIPS differ from the model after {wrong[0]} vectors"


PARTIAL_MASK_SETS = (
    dict(fft_log2=9, cp_len=113, ant_mask=0x4, modulation=airif.QAM256, sample_period=4),
    dict(fft_log2=7, cp_len=9, ant_mask=0x1, modulation=airif.QAM16, sample_period=5),
    dict(fft_log2=8, cp_len=40, ant_mask=0xB, modulation=airif.QAM64, sample_period=4),
)


@cocotb.test()
async def partial_mask_bit_exact(dut):
    """A burst on fewer than four antennas, every LLR equal to the bit-exact model."""
    number = int(os.environ.get("HM_MASK_SET", "0"))
    fields = dict(PARTIAL_MASK_SETS[number])
    tb = Testbench(dut, build=BUILD, seed=97 + number)
    await tb.start()
    log2 = fields.pop("fft_log2")
    cfg = full_load_config(log2, fields.pop("cp_len"), tag=0x80 + number, num_symbols=3, **fields)
    await hm_regs.configure(tb, cfg)

    # Start the model at this set, because no sample was sent under the reset set
    tb.reset_model(cfg)
    tb.set_pacing(cfg["sample_period"])
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB)
    stream = stimulus.burst_stream([cfg], [scenario], tb.num_antennas, tb.rng, gap=2 * (1 << log2) + 300, tail=300)
    tb.scoreboard.expect(ExpectedBurst(cfg, stream.bursts[0].burst))
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    await tb.wait_records(cfg["num_symbols"], 200_000)
    board = tb.scoreboard
    tb.log.info("%s: %d records compared with the model, %d LLRs differ, %d of %d bits wrong",
                describe(cfg), board.model_checked, board.llr_mismatches, board.bit_errors, board.bits)
    tb.assert_clean()
