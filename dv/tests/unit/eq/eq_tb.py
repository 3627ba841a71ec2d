"""cocotb testbench of hm_eq with models of hm_fft, hm_chest and hm_track."""

import os
import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import eq_ref as ref
from hm_model import eq as eq_model

ANTENNAS = int(os.environ.get("HM_EQ_ANTENNAS", "4"))
PILOTS = [-43, -15, 14, 42]
KIND_CES1, KIND_DATA = 0, 2


def cfg_word(fft_log2, half, pilots, modulation=1, tag=0x5A, ant_mask=0xF):
    bins = [0] * 16
    for i, k in enumerate(pilots):
        bins[i] = k & 0x7FF
    fields = [(tag, 8), (fft_log2, 4), (16, 10), (4, 7), (ant_mask, 4), (half, 10), (len(pilots), 5)]
    fields += [(b, 11) for b in reversed(bins)]
    fields += [(modulation, 3), (16, 10), (4, 4), (0, 1), (3, 3), (16, 5), (0x4000, 16), (32, 8)]
    return ref.pack(fields)


def desc_word(burst, symbol, kind=KIND_DATA, last=0, emit=1, ant_use=0xF, exponents=(0, 0, 0, 0), replay=0, slot=0,
              ant_frame=None):
    ant_frame = ant_use if ant_frame is None else ant_frame
    fields = [(replay, 1), (burst, 8), (slot, 2), (kind, 2), (symbol, 10), (last, 1), (emit, 1), (0, 1), (0, 1),
              (ant_frame, 4), (ant_use, 4)]
    fields += [(e, 4) for e in reversed(exponents)]
    fields += [(0, 24), (0, 32)]
    return ref.pack(fields)


CFG_BITS = 8 + 4 + 10 + 7 + 4 + 10 + 5 + 16 * 11 + 3 + 10 + 4 + 1 + 3 + 5 + 16 + 8


class Bench:
    def __init__(self, dut, rng, fft_log2=7, half=52, pilots=PILOTS, exp_chan=None, cfg_slot=0):
        self.dut = dut
        self.cfg_slot = cfg_slot
        self.rng = rng
        self.n = 1 << fft_log2
        self.fft_log2 = fft_log2
        self.half = half
        self.pilots = pilots
        self.credits = 3
        self.max_credits = 3
        self.records = []
        self.pilot_frames = []
        self.corr_plan = {}
        self.ready_rate = 1.0
        self.corr_delay = 20
        self.bank = {}
        self.chan = {}
        self.noise = [0] * ANTENNAS
        self.exp_chan = exp_chan or [0] * ANTENNAS
        self.frame_starts = []
        self.done = []
        self.current = None
        self.cut_cycle = None
        self.truncated = []
        self.credit_times = []
        self.late_reads = 0
        self.taken = [0, 0]
        self.returned = [0, 0]
        self.ready_alternate = False
        self.credit_log = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        for name in ("bin_valid_i", "desc_valid_i", "corr_valid_i", "cut_valid_i", "rec_ready_i", "bin_i", "desc_i",
                     "corr_i", "cut_i", "bank_valid_i", "bank_ready_i", "bank_burst_i", "bank_replay_i",
                     "bank_exp_i", "noise_var_i", "ch_rd_data_i", "cut_slot_i"):
            getattr(dut, name).value = 0
        dut.cfg_slots_i.value = cfg_word(self.fft_log2, self.half, self.pilots) << (CFG_BITS * self.cfg_slot)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.chest())
        cocotb.start_soon(self.track())
        cocotb.start_soon(self.collect())
        cocotb.start_soon(self.count_credits())
        cocotb.start_soon(self.watch_done())

    def set_bank(self, burst, channel, noise):
        """Bank 0 holds burst's estimate: channel[a][bin] complex, noise[a] words."""
        self.chan = channel
        self.noise = noise
        dut = self.dut
        dut.bank_valid_i.value = 1
        dut.bank_ready_i.value = 1
        dut.bank_burst_i.value = burst
        dut.bank_exp_i.value = ref.pack([(e, 4) for e in reversed(self.exp_chan)])
        dut.noise_var_i.value = ref.pack([(v, 16) for v in reversed(noise)])

    async def chest(self):
        # A read whose word has not returned when its bank is released returns zeros
        pipe = deque([None, None])
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            request = [int(dut.ch_rd_bin_o.value), int(dut.ch_rd_bank_o.value)] if dut.ch_rd_valid_o.value else None
            pipe.append(request)
            ready = pipe.popleft()
            released = int(dut.bank_release_o.value)
            for item in pipe:
                if item is not None and released >> item[1] & 1:
                    item.append("released")
                    self.late_reads += 1
            if ready is not None and self.chan:
                if len(ready) > 2:
                    dut.ch_rd_data_i.value = 0
                    continue
                bin_index = ready[0]
                words = [(ref.pack([(int(self.chan[a][bin_index].real), 16),
                                    (int(self.chan[a][bin_index].imag), 16)]), 32)
                         for a in reversed(range(ANTENNAS))]
                dut.ch_rd_data_i.value = ref.pack(words)

    async def count_credits(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if self.dut.credit_o.value:
                self.credits += 1
                self.credit_times.append(self.cycle_now())
                assert self.credits <= self.max_credits, "more credits returned than taken"
                context = int(self.dut.credit_replay_o.value)
                self.returned[context] += 1
                self.credit_log.append((self.cycle_now(), context))
                assert self.returned[context] <= self.taken[context], f"credit of context {context} never taken"

    async def track(self):
        dut = self.dut
        owed = deque()
        frame = None
        cycle = 0
        while True:
            await FallingEdge(dut.clk_i)
            cycle += 1
            if dut.pilot_valid_o.value:
                beat = int(dut.pilot_o.value)
                first, last, pair, l_re, l_im, u_re, u_im = ref.unpack(beat, [1, 1, 5, 16, 16, 16, 16])
                if first:
                    assert dut.pilot_desc_valid_o.value
                    desc = int(dut.pilot_desc_o.value)
                    burst = (desc >> (len_desc() - 9)) & 0xFF
                    symbol = (desc >> (len_desc() - 23)) & 0x3FF
                    frame = {"burst": burst, "symbol": symbol, "pairs": []}
                frame["pairs"].append((pair, ref.signed(l_re, 16), ref.signed(l_im, 16), ref.signed(u_re, 16),
                                       ref.signed(u_im, 16)))
                if last:
                    self.pilot_frames.append(frame)
                    owed.append((cycle + self.corr_delay, frame["burst"], frame["symbol"]))
            dut.corr_valid_i.value = 0
            if owed and owed[0][0] <= cycle:
                _, burst, symbol = owed.popleft()
                cpe, slope, snr = self.corr_plan.get(symbol, ((16384, 0), 0, 40))
                dut.corr_i.value = ref.pack([(0, 1), (burst, 8), (symbol, 10), (cpe[0], 16), (cpe[1], 16),
                                             (slope, 16), (snr, 8)])
                dut.corr_valid_i.value = 1

    async def collect(self):
        dut = self.dut
        record = None
        while True:
            await FallingEdge(dut.clk_i)
            if self.ready_alternate:
                ready = self.cycle_now() % 2
            else:
                ready = int(self.rng.random() < self.ready_rate)
            dut.rec_ready_i.value = ready
            if not (dut.rec_valid_o.value and ready):
                continue
            word = int(dut.rec_o.value)
            (header, last, burst, symbol, tag, snr, first, flag_last, aborted, fallback, ant_drop, modulation, re,
             im, rel) = ref.unpack(word, [1, 1, 8, 10, 8, 8, 1, 1, 1, 1, 1, 3, 16, 16, 16])
            if header:
                if record is not None:
                    # A header before the last beat closes a cut record, which the decoder drops
                    self.truncated.append(record)
                record = {"burst": burst, "symbol": symbol, "tag": tag, "snr": snr, "first": first,
                          "last": flag_last, "abort": aborted, "ant_drop": ant_drop, "beats": []}
                self.current = record
            else:
                assert record is not None, f"data beat outside a record after {len(self.records)} records, word {word:023x}"
                record["beats"].append((ref.signed(re, 16), ref.signed(im, 16), rel))
            if last:
                record["end"] = self.cycle_now()
                self.records.append(record)
                record = None

    async def watch_done(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            await ReadOnly()
            if dut.burst_done_o.value:
                self.done.append({"burst": int(dut.burst_done_id_o.value), "replay": int(dut.burst_done_replay_o.value),
                                  "slot": int(dut.burst_done_slot_o.value), "snr": int(dut.burst_done_snr_o.value)})

    async def send_frame(self, desc, values, ant_use_list, wait_credit=True):
        """Drive one frame: values[a][bin] complex for the antennas in ant_use_list."""
        dut = self.dut
        while wait_credit and self.credits == 0:
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        if wait_credit:
            self.credits -= 1
        self.taken[desc >> (len_desc() - 1) & 1] += 1
        self.frame_starts.append(self.cycle_now())
        count = 0
        total = self.n * len(ant_use_list)
        for i in range(self.n):
            b = ref.bit_reverse(i, self.fft_log2)
            for a in ant_use_list:
                v = values[a][b]
                dut.bin_valid_i.value = 1
                dut.bin_i.value = ref.pack([(count == 0, 1), (count == total - 1, 1), (b, 11), (a, 2),
                                            (int(v.real), 18), (int(v.imag), 18)])
                dut.desc_valid_i.value = int(count == 0)
                dut.desc_i.value = desc
                count += 1
                await FallingEdge(dut.clk_i)
        dut.bin_valid_i.value = 0
        dut.desc_valid_i.value = 0

    def cycle_now(self):
        return int(cocotb.utils.get_sim_time("ns")) // 10


def len_desc():
    return 1 + 8 + 2 + 2 + 10 + 1 + 1 + 1 + 1 + 4 + 4 + 16 + 24 + 32


def random_frame(rng, n, scale=20000):
    return [[complex(rng.randint(-scale, scale), rng.randint(-scale, scale)) for _ in range(n)]
            for _ in range(ANTENNAS)]


def expected_symbol(bench, values, ant_use, exponents, cpe, slope):
    """Reference record beats and pilot values of one data frame."""
    xs = {}
    for b in range(bench.n):
        terms = []
        for a in range(ANTENNAS):
            if (ant_use >> a) & 1:
                terms.append((values[a][b], bench.chan[a][b], bench.noise[a], exponents[a] - bench.exp_chan[a]))
        xs[b] = ref.combine_bin(terms)
    beats = []
    for k in ref.data_subcarriers(bench.half, bench.pilots):
        x_re, x_im, rel = xs[k % bench.n]
        o_re, o_im = ref.correct(x_re, x_im, cpe, slope, k)
        beats.append((o_re, o_im, rel))
    pilots = [(i, *xs[k % bench.n][:2], *xs[(k + 1) % bench.n][:2]) for i, k in enumerate(bench.pilots)]
    return beats, pilots


async def run_burst(bench, symbols, masks, cpes, slopes, exps, burst=1, cut=None):
    rng = bench.rng
    frames = []
    for s in range(symbols):
        values = random_frame(rng, bench.n)
        bench.corr_plan[s] = (cpes[s], slopes[s], 30 + s)
        frames.append(values)
    for s in range(symbols):
        used = [a for a in range(ANTENNAS)]
        desc = desc_word(burst, s, last=int(s == symbols - 1), ant_use=masks[s], exponents=exps[s], slot=bench.cfg_slot)
        await bench.send_frame(desc, frames[s], used)
        if cut is not None and s == cut[0]:
            await send_cut(bench, burst, cut[1], cut[2])
    return frames


async def send_cut(bench, burst, last_valid, none_valid):
    bench.cut_cycle = bench.cycle_now()
    bench.dut.cut_valid_i.value = 1
    bench.dut.cut_slot_i.value = bench.cfg_slot
    bench.dut.cut_i.value = ref.pack([(0, 1), (burst, 8), (last_valid, 10), (none_valid, 1)])
    await FallingEdge(bench.dut.clk_i)
    bench.dut.cut_valid_i.value = 0


def check_records(bench, frames, masks, cpes, slopes, exps, symbols, burst=1):
    for s in range(symbols):
        rec = bench.records[s]
        want, pilots = expected_symbol(bench, frames[s], masks[s], exps[s], cpes[s], slopes[s])
        assert rec["burst"] == burst and rec["symbol"] == s, (rec["burst"], rec["symbol"], s)
        assert rec["first"] == int(s == 0) and rec["tag"] == 0x5A and rec["snr"] == 30 + s
        assert rec["ant_drop"] == int(masks[s] != 0xF)
        assert len(rec["beats"]) == len(want), (len(rec["beats"]), len(want))
        for j, (got, exp) in enumerate(zip(rec["beats"], want)):
            assert got == exp, f"symbol {s} beat {j}: got {got} want {exp}"
        frame = bench.pilot_frames[s]
        assert frame["symbol"] == s
        assert [tuple(p) for p in frame["pairs"]] == [tuple(p) for p in pilots], f"pilots of symbol {s}"


def make_channel(rng, n, gains):
    return [[complex(rng.randint(-g, g), rng.randint(-g, g)) for _ in range(n)] for g in gains]


@cocotb.test()
async def combine_and_correct(dut):
    """Combining over antenna masks, weights, exponents, CPE and slope, with output hold-off."""
    rng = random.Random(21)
    bench = Bench(dut, rng, exp_chan=[1, 0, 2, 1][:ANTENNAS], cfg_slot=2)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [12000, 6000, 9000, 3000][:ANTENNAS]),
                   [(12 << 11) | 1500, (14 << 11) | 700, (10 << 11) | 2000, (16 << 11) | 5][:ANTENNAS])
    await Timer(1000, unit="ns")
    symbols = 8
    full = (1 << ANTENNAS) - 1
    masks = [full, full & 0x5, 0x1, full & 0xE, full & 0x3, full, full & 0x6, full][:symbols]
    cpes = [(16384, 0), (11585, 11585), (0, -16384), (-16000, 3000), (16384, 0), (15000, -6000), (2000, 16000),
            (16384, 0)]
    slopes = [0, 40, -40, 300, -1000, 0, 7, -7]
    exps = [(2, 2, 2, 2), (3, 1, 2, 0), (1, 1, 1, 1), (4, 0, 3, 2), (2, 2, 2, 2), (0, 0, 0, 0), (3, 3, 3, 3),
            (2, 1, 0, 2)]
    bench.ready_rate = 0.6
    frames = await run_burst(bench, symbols, masks, cpes, slopes, exps)
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == symbols and bench.credits == 3:
            break
    assert len(bench.records) == symbols, f"{len(bench.records)} records"
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    assert bench.records[-1]["last"] == 1
    assert bench.credits == 3, f"{bench.credits} credits back"
    assert bench.done == [{"burst": 1, "replay": 0, "slot": 2, "snr": 30 + symbols - 1}], bench.done
    dut._log.info("%d records bit-exact, all credits back, burst end reported once", symbols)


@cocotb.test()
async def hold_off(dut):
    """Long output hold-off: no slot overwritten, nothing lost, credits never above 3."""
    rng = random.Random(5)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    await Timer(1000, unit="ns")
    symbols = 10
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols

    async def stall():
        while True:
            bench.ready_rate = 0.0
            await Timer(rng.randint(500, 3000) * 10, unit="ns")
            bench.ready_rate = 0.9
            await Timer(rng.randint(50, 400) * 10, unit="ns")

    stalling = cocotb.start_soon(stall())
    frames = await run_burst(bench, symbols, masks, cpes, slopes, exps)
    for _ in range(60000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == symbols:
            break
    stalling.cancel()
    bench.ready_rate = 1.0
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    assert bench.credits == 3
    dut._log.info("%d records intact after hold-off", symbols)


async def run_cut(dut, seed, after, last_valid, none_valid=0, ready_rate=0.3, symbols=6, when=None, hold=None):
    """Cut burst 1 and check the records against the cut rule.

    The cut follows frame `after`, or fires once `when(bench)` holds. With
    `hold` set, the output is held off from the moment that many records
    have left until the cut.
    """
    rng = random.Random(seed)
    bench = Bench(dut, rng, cfg_slot=1)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    await Timer(1000, unit="ns")
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols
    bench.ready_rate = ready_rate

    async def cut_on_condition():
        while not when(bench):
            await FallingEdge(dut.clk_i)
        await send_cut(bench, 1, last_valid, none_valid)
        bench.ready_rate = ready_rate

    async def hold_until_cut():
        while len(bench.records) < hold:
            await FallingEdge(dut.clk_i)
        bench.ready_rate = 0.0
        while bench.cut_cycle is None:
            await FallingEdge(dut.clk_i)
        bench.ready_rate = ready_rate

    if when is not None:
        cocotb.start_soon(cut_on_condition())
    if hold is not None:
        cocotb.start_soon(hold_until_cut())
    frames = await run_burst(bench, symbols, masks, cpes, slopes, exps,
                             cut=None if when is not None else (after, last_valid, none_valid))
    kept = 0 if none_valid else last_valid + 1
    for _ in range(20000):
        await FallingEdge(dut.clk_i)
        if bench.records and bench.records[-1]["abort"] and bench.credits == 3:
            break
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    summary = [(r["symbol"], r["abort"], r["end"]) for r in bench.records]
    dut._log.info("cut at cycle %s, records (symbol, abort, end cycle) %s, cut short %s", bench.cut_cycle, summary,
                  [(r["symbol"], len(r["beats"])) for r in bench.truncated])

    # Valid records whole and bit-exact, invalid ones only if they were wholly out before the cut
    assert bench.records and bench.records[-1]["abort"] == 1, summary
    valid = [r for r in bench.records[:-1] if r["symbol"] <= last_valid and not none_valid]
    early = [r for r in bench.records[:-1] if r not in valid]
    assert [r["symbol"] for r in valid] == list(range(kept)), summary
    check_records(bench, frames, masks, cpes, slopes, exps, kept)
    for r in early:
        assert r["end"] < bench.cut_cycle, f"record of symbol {r['symbol']} left after the cut"
    for r in bench.truncated:
        assert r["symbol"] > last_valid or none_valid, "a valid record was cut short"
    abort = bench.records[-1]
    assert abort["beats"] == [] and abort["symbol"] == (0 if none_valid else last_valid)
    assert abort["first"] == int(bool(none_valid)), abort
    assert bench.credits == 3, f"{bench.credits} credits back"
    whole = [r["symbol"] for r in bench.records[:-1]]
    snr = 0 if none_valid or not whole else 30 + whole[-1]
    assert bench.done == [{"burst": 1, "replay": 0, "slot": 1, "snr": snr}], bench.done
    return bench, early


@cocotb.test()
async def cut_and_abort(dut):
    """A cut after frame 2 keeps symbols 0 and 1 and closes the burst with an abort record."""
    _, early = await run_cut(dut, 8, after=2, last_valid=1)
    assert not early
    dut._log.info("cut after frame 2: symbols 0 and 1 kept, abort record follows")


@cocotb.test()
async def cut_after_frame_3(dut):
    """A cut after frame 3 keeps symbols 0 and 1, and no record of a later symbol leaves after the cut."""
    _, early = await run_cut(dut, 8, after=3, last_valid=1)
    dut._log.info("cut after frame 3: symbols 0 and 1 kept, %d later records were wholly out before the cut",
                  len(early))


@cocotb.test()
async def cut_during_readout(dut):
    """Output held after record 1, cut after frame 3: no data beat of symbol 2 or 3 leaves."""
    bench, early = await run_cut(dut, 8, after=3, last_valid=1, hold=2)
    assert not early
    cut_short = [(r["symbol"], len(r["beats"])) for r in bench.truncated]
    assert cut_short in ([], [(2, 0)]), cut_short
    dut._log.info("symbol 2 %s, symbol 3 dropped inside the unit",
                  "ends at its offered header" if cut_short else "dropped inside the unit")


@cocotb.test()
async def cut_truncates_record(dut):
    """A cut that meets the record of symbol 2 partly out ends it without its last beat."""

    def partly_out(bench):
        record = bench.current
        return record is not None and record["symbol"] == 2 and len(record["beats"]) >= 5

    bench, _ = await run_cut(dut, 9, after=None, last_valid=1, when=partly_out)
    assert [r["symbol"] for r in bench.truncated] == [2], bench.truncated
    dut._log.info("record of symbol 2 cut short after %d beats", len(bench.truncated[0]["beats"]))


@cocotb.test()
async def cut_none_valid(dut):
    """A cut with no valid symbol drops every frame of the burst and reports SNR 0."""
    await run_cut(dut, 12, after=1, last_valid=0, none_valid=1)
    dut._log.info("cut with none valid: abort record only")


async def run_two_aborts(dut, gap):
    """Cut bursts 5 and 6 with no valid symbol, `gap` clocks apart, with the output held."""
    rng = random.Random(44)
    bench = Bench(dut, rng)
    await bench.start()
    bench.ready_rate = 0.0
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    await send_cut(bench, 5, 0, 1)
    for _ in range(gap):
        await FallingEdge(dut.clk_i)
    await send_cut(bench, 6, 0, 1)

    # Hold the output well past the first abort record reaching the head
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    assert not bench.records, "a record left while the output was held"
    bench.ready_rate = 1.0
    for _ in range(500):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == 2:
            break
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    summary = [(r["burst"], r["abort"], r["first"], r["symbol"], len(r["beats"])) for r in bench.records]
    dut._log.info("cuts %d clocks apart, abort records (burst, abort, first, symbol, beats) %s", gap + 1, summary)

    # Check one header-only abort record and one burst end per burst
    assert sorted(summary) == [(5, 1, 1, 0, 0), (6, 1, 1, 0, 0)], summary
    assert all(r["tag"] == 0x5A for r in bench.records)
    assert sorted((d["burst"], d["snr"]) for d in bench.done) == [(5, 0), (6, 0)], bench.done


@cocotb.test()
async def aborts_held_output(dut):
    """Two cuts with no valid symbol while the output is held: each abort record keeps its own burst."""
    await run_two_aborts(dut, 10)
    dut._log.info("the second abort waited for the first abort record to leave")


@cocotb.test()
async def aborts_back_to_back(dut):
    """Two cuts with no valid symbol on consecutive clocks: each abort record keeps its own burst."""
    await run_two_aborts(dut, 0)
    dut._log.info("back-to-back aborts left with their own headers")


@cocotb.test()
async def open_burst_limit_aborts(dut):
    """Eight bursts cut with the output held, twice over: every abort record leaves once, in its own burst."""
    rng = random.Random(45)
    bench = Bench(dut, rng)
    await bench.start()
    open_limit = 8
    for round_index, first in enumerate((20, 40)):
        bench.ready_rate = 0.0
        bursts = list(range(first, first + open_limit))
        for burst in bursts:
            await send_cut(bench, burst, 0, 1)
            for _ in range(rng.randint(0, 3)):
                await FallingEdge(dut.clk_i)
        for _ in range(300):
            await FallingEdge(dut.clk_i)
        assert len(bench.records) == round_index * open_limit, "a record left while the output was held"
        dut._log.info("round %d: %d cuts pending behind the held output", round_index, open_limit)
        bench.ready_rate = 1.0
        for _ in range(2000):
            await FallingEdge(dut.clk_i)
            if len(bench.records) == (round_index + 1) * open_limit:
                break
        for _ in range(50):
            await FallingEdge(dut.clk_i)
        got = sorted((r["burst"], r["abort"], r["first"], len(r["beats"]))
                     for r in bench.records[round_index * open_limit:])
        assert got == [(b, 1, 1, 0) for b in bursts], got
        dut._log.info("round %d: %d abort records left, one per burst", round_index, open_limit)
    assert sorted(d["burst"] for d in bench.done) == list(range(20, 28)) + list(range(40, 48)), bench.done

    # Run a whole burst past the table of finished cuts
    bench.records = []
    bench.pilot_frames = []
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    await Timer(1000, unit="ns")
    symbols = 3
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols
    frames = await run_burst(bench, symbols, masks, cpes, slopes, exps)
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == symbols and bench.credits == 3:
            break
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    dut._log.info("a later burst of %d symbols passed the table of finished cuts untouched", symbols)


async def run_two_cuts(dut, live_first):
    """Replay symbols 0 and 1 of stored burst 1 and cut it by a live cut at 3 and a replay abort at 1."""
    rng = random.Random(52)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    dut.bank_replay_i.value = 1
    await Timer(1000, unit="ns")
    symbols = 2
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols

    async def cut(replay, last_valid):
        """Send one cut and return the ignored report of the clock after it."""
        bench.cut_cycle = bench.cycle_now()
        dut.cut_valid_i.value = 1
        dut.cut_i.value = ref.pack([(replay, 1), (1, 8), (last_valid, 10), (0, 1)])
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 0
        return int(dut.cut_ignored_o.value)

    # Replay symbols 0 and 1 behind a held output, then the replay abort and a late live cut
    bench.ready_rate = 0.0
    frames = []
    for s in range(symbols):
        frames.append(random_frame(rng, bench.n))
        bench.corr_plan[s] = (cpes[s], slopes[s], 30 + s)
    for s in range(symbols):
        await bench.send_frame(desc_word(1, s, replay=1, ant_use=full, exponents=exps[s]), frames[s],
                               list(range(ANTENNAS)))
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    order = [(0, 3), (1, 1)] if live_first else [(1, 1), (0, 3)]
    reports = []
    for replay, last_valid in order:
        reports.append(await cut(replay, last_valid))
        await FallingEdge(dut.clk_i)
    dut._log.info("cuts (replay, last valid) %s with the output held, ignored reports %s", order, reports)
    # A later cut that keeps more symbols than the pending one changes nothing and is reported
    assert reports == ([0, 0] if live_first else [0, 1]), f"ignored reports {reports}"

    bench.ready_rate = 1.0
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if bench.records and bench.records[-1]["abort"] and bench.credits == 3:
            break
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    summary = [(r["symbol"], r["abort"]) for r in bench.records]
    assert summary == [(0, 0), (1, 0), (1, 1)], summary
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    assert [d["burst"] for d in bench.done] == [1], bench.done
    dut._log.info("records 0 and 1, then the abort record of symbol 1, burst closed once")


@cocotb.test()
async def live_cut_then_replay_cut(dut):
    """A stored burst cut in its live pass and then by its replay abort closes after the replay's last record."""
    await run_two_cuts(dut, live_first=True)


@cocotb.test()
async def replay_cut_then_live_cut(dut):
    """A stored burst cut by its replay abort keeps that cut when a live cut naming a later symbol follows."""
    await run_two_cuts(dut, live_first=False)


async def run_recut(dut, replay, delay, hold=200):
    """Cut burst 1 at symbol 2 and cut it again at symbol 0 once its abort record is in the readout.

    The output is held for `hold` clocks from the moment the abort record
    enters the readout. The second cut comes `delay` clocks after that
    moment, or with `delay` None in the clock in which the abort record is
    handed on.
    """
    rng = random.Random(55)
    bench = Bench(dut, rng, cfg_slot=1)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    dut.bank_replay_i.value = replay
    await Timer(1000, unit="ns")
    symbols = 3
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols
    frames = []
    for s in range(symbols):
        frames.append(random_frame(rng, bench.n))
        bench.corr_plan[s] = (cpes[s], slopes[s], 30 + s)

    async def cut(cut_replay, last_valid):
        """Send one cut and return the ignored report of the clock after it, which lasts one clock."""
        dut.cut_valid_i.value = 1
        dut.cut_slot_i.value = bench.cfg_slot
        dut.cut_i.value = ref.pack([(cut_replay, 1), (1, 8), (last_valid, 10), (0, 1)])
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 0
        report = int(dut.cut_ignored_o.value)
        await FallingEdge(dut.clk_i)
        assert not dut.cut_ignored_o.value, "the ignored report lasted more than one clock"
        return report

    # Send symbols 0 to 2 of a longer burst, then cut it at symbol 2
    for s in range(symbols):
        await bench.send_frame(desc_word(1, s, replay=replay, ant_use=full, exponents=exps[s],
                                         slot=bench.cfg_slot), frames[s], list(range(ANTENNAS)))
    assert await cut(replay, 2) == 0, "the first cut was reported as ignored"

    # Hold the output once the abort record enters the readout, then cut again at symbol 0
    start_abort = dut.u_eq.start_abort
    for _ in range(20000):
        if start_abort.value:
            break
        await FallingEdge(dut.clk_i)
    assert start_abort.value, "the abort record never entered the readout"
    entered = bench.cycle_now()
    bench.ready_rate = 0.0
    if delay is not None:
        for _ in range(delay):
            await FallingEdge(dut.clk_i)
        assert await cut(0, 0) == 1, "the second cut was not reported as ignored"
        dut._log.info("abort record entered the readout at cycle %d, second cut %d clocks later", entered, delay)
    while bench.cycle_now() < entered + hold:
        await FallingEdge(dut.clk_i)
    assert not bench.done, "the burst closed while the output was held"
    bench.ready_rate = 1.0
    if delay is None:
        # Cut again beside the ready that hands the abort record on
        for _ in range(4000):
            head = ref.unpack(int(dut.rec_o.value), [1, 1, 8, 10, 8, 8, 1, 1, 1, 1, 1, 3, 16, 16, 16])
            if dut.rec_valid_o.value and head[0] and head[8]:
                break
            await FallingEdge(dut.clk_i)
        assert await cut(0, 0) == 1, "the second cut was not reported as ignored"
        assert bench.done, "the abort record did not leave beside the second cut"
        dut._log.info("abort record entered the readout at cycle %d, second cut as it left", entered)

    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if bench.records and bench.records[-1]["abort"] and bench.credits == 3:
            break
    for _ in range(500):
        await FallingEdge(dut.clk_i)
    summary = [(r["symbol"], r["abort"], r["first"], len(r["beats"])) for r in bench.records]
    dut._log.info("records (symbol, abort, first, beats) %s, burst ends %s", summary, bench.done)

    # Check the records of the first cut, one abort record and one burst end
    assert [(r["symbol"], r["abort"]) for r in bench.records] == [(0, 0), (1, 0), (2, 0), (2, 1)], summary
    assert not bench.truncated, bench.truncated
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    assert bench.records[-1]["first"] == 0 and not bench.records[-1]["beats"], summary
    assert bench.done == [{"burst": 1, "replay": replay, "slot": 1, "snr": 32}], bench.done
    assert bench.credits == 3, f"{bench.credits} credits back"


@cocotb.test()
async def recut_as_abort_enters_readout(dut):
    """A second cut in the clock in which the abort record enters the readout leaves the burst closed once."""
    await run_recut(dut, replay=0, delay=0)
    dut._log.info("second cut ignored, one abort record at symbol 2")


@cocotb.test()
async def recut_after_abort_issued(dut):
    """A second cut while the abort record waits behind a held output leaves the burst closed once."""
    await run_recut(dut, replay=0, delay=30)
    dut._log.info("second cut ignored, one abort record at symbol 2")


@cocotb.test()
async def recut_after_replay_abort_issued(dut):
    """A live cut after a replay abort has entered the readout leaves the stored burst closed once."""
    await run_recut(dut, replay=1, delay=30)
    dut._log.info("live cut ignored, one abort record at symbol 2 in the replay context")


@cocotb.test()
async def recut_as_abort_leaves(dut):
    """A second cut in the clock in which the abort record is handed on leaves the burst closed once."""
    await run_recut(dut, replay=0, delay=None)
    dut._log.info("second cut ignored, one abort record at symbol 2")


@cocotb.test()
async def abort_slot_from_cut(dut):
    """An abort record with no frame of its burst seen takes the slot that comes with the cut."""
    rng = random.Random(53)
    bench = Bench(dut, rng)
    await bench.start()
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    dut.cut_valid_i.value = 1
    dut.cut_slot_i.value = 2
    dut.cut_i.value = ref.pack([(1, 1), (9, 8), (0, 10), (1, 1)])
    await FallingEdge(dut.clk_i)
    dut.cut_valid_i.value = 0
    dut.cut_slot_i.value = 0
    for _ in range(200):
        await FallingEdge(dut.clk_i)
    summary = [(r["burst"], r["abort"], r["first"]) for r in bench.records]
    assert summary == [(9, 1, 1)], summary
    assert [(d["burst"], d["slot"]) for d in bench.done] == [(9, 2)], bench.done
    dut._log.info("abort record of burst 9 closed under slot 2 of its cut")


@cocotb.test()
async def bankless_frame_releases_nothing(dut):
    """A discarded frame of a cut burst whose bank is already free leaves the other burst's bank alone."""
    rng = random.Random(54)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_bank(0, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    dut.bank_replay_i.value = 1
    await Timer(1000, unit="ns")
    await FallingEdge(dut.clk_i)
    releases = []

    async def watch_release():
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            if int(dut.bank_release_o.value):
                releases.append((bench.cycle_now(), int(dut.bank_release_o.value)))

    cocotb.start_soon(watch_release())

    # Bank 0 holds the replay of burst 0, burst 1 is cut at symbol 3 and its bank is gone
    await send_cut(bench, 1, 3, 0)
    values = random_frame(rng, bench.n)
    await bench.send_frame(desc_word(1, 6), values, list(range(ANTENNAS)))
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    assert not releases, f"bank released by a frame without a bank: {releases}"
    assert bench.credits == 3 and not bench.records
    dut._log.info("late frame of the cut burst discarded, the replaying burst keeps bank 0")


@cocotb.test()
async def single_antenna_release(dut):
    """One antenna per bin: the bank is released only after the last bin's estimate has been read."""
    rng = random.Random(31)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [9000] * ANTENNAS), [(12 << 11) | 900] * ANTENNAS)
    await Timer(1000, unit="ns")
    symbols = 3
    masks = [0x1] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols
    frames = []
    for s in range(symbols):
        frames.append(random_frame(rng, bench.n))
        bench.corr_plan[s] = (cpes[s], slopes[s], 30 + s)
    for s in range(symbols):
        desc = desc_word(1, s, last=int(s == symbols - 1), ant_use=0x1, exponents=exps[s])
        await bench.send_frame(desc, frames[s], [0])
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == symbols and bench.credits == 3:
            break
    assert bench.late_reads == 0, f"{bench.late_reads} estimate reads were still in flight at the bank release"
    check_records(bench, frames, masks, cpes, slopes, exps, symbols)
    dut._log.info("%d one-antenna records bit-exact, the last bin's estimate read before the release", symbols)


@cocotb.test()
async def ces_credit(dut):
    """A channel-estimation frame passes and returns its credit."""
    rng = random.Random(2)
    bench = Bench(dut, rng)
    await bench.start()
    values = random_frame(rng, bench.n)
    await bench.send_frame(desc_word(7, 0, kind=KIND_CES1), values, list(range(ANTENNAS)))
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    assert bench.credits == 3 and not bench.records and not bench.pilot_frames
    dut._log.info("CES frame returned its credit")


@cocotb.test()
async def full_load_credits(dut):
    """Largest FFT at full load: three credits never hold back a frame, and the credit round trip is measured."""
    large = ANTENNAS == 4
    fft_log2 = 11 if large else 9
    n = 1 << fft_log2
    cp = n // 16
    half = int(n * 0.4)
    symbol_period = 4 * (n + cp)
    frame_span = n * ANTENNAS
    # Budget of the data movement: FFT output span, frame span, readout and pipeline
    credit_bound = (2 * frame_span + n + 130) // 3
    rng = random.Random(77)
    bench = Bench(dut, rng, fft_log2=fft_log2, half=half)
    await bench.start()
    bench.set_bank(1, make_channel(rng, n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    await Timer(1000, unit="ns")
    full = (1 << ANTENNAS) - 1
    bench.corr_delay = 40

    async def run(frames, spacing, burst):
        """Scheduler model: a frame starts once its samples are in and a credit is free."""
        queue = deque()
        starts, waits = [], []
        values = [random_frame(rng, n) for _ in range(frames)]
        origin = bench.cycle_now() + 10

        async def drive():
            for k in range(frames):
                while not queue:
                    await FallingEdge(dut.clk_i)
                at = queue.popleft()
                while bench.cycle_now() < at:
                    await FallingEdge(dut.clk_i)
                desc = desc_word(burst, k, last=int(k == frames - 1), ant_use=full, exponents=(1, 1, 1, 1))
                await bench.send_frame(desc, values[k], list(range(ANTENNAS)), wait_credit=False)

        driver = cocotb.start_soon(drive())
        for k in range(frames):
            ready_at = origin + k * spacing
            # The transform takes one frame at a time
            free_at = starts[-1] + frame_span if starts else origin
            while bench.cycle_now() < max(ready_at, free_at) or bench.credits == 0:
                await FallingEdge(dut.clk_i)
            bench.credits -= 1
            start = bench.cycle_now()
            starts.append(start)
            waits.append(start - max(ready_at, free_at))
            # The FFT delivers the first bin one frame span after the frame starts
            queue.append(start + frame_span)
        await driver
        return starts, waits, values

    dut._log.info("full load: N = %d, CP = %d, %d antennas, a symbol every %d clocks", n, cp, ANTENNAS, symbol_period)
    bench.credit_times = []
    starts, waits, values = await run(6, symbol_period, 1)
    for _ in range(3 * symbol_period):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == 6 and bench.credits == 3:
            break
    assert len(bench.records) == 6, f"{len(bench.records)} records"
    assert max(waits) == 0, f"credit held back a frame: waits {waits}"
    returns = bench.credit_times[:6]
    round_trip = max(r - s for r, s in zip(returns, starts))
    dut._log.info("full load: frame starts every %d clocks, no credit wait, credit round trip %d clocks",
                  starts[1] - starts[0], round_trip)

    # Saturate the scheduler to find the period the credits alone allow
    dut.bank_valid_i.value = 0
    dut.bank_ready_i.value = 0
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    bench.set_bank(2, bench.chan, bench.noise)
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    bench.records.clear()
    bench.credit_times = []
    starts, waits, values = await run(6, 0, 2)
    for _ in range(3 * symbol_period):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == 6 and bench.credits == 3:
            break
    assert len(bench.records) == 6, f"{len(bench.records)} records"
    returns = bench.credit_times[:6]
    round_trip = max(r - s for r, s in zip(returns, starts))
    periods = [b - a for a, b in zip(starts, starts[1:])]
    dut._log.info("saturated: frame starts %s apart, credit round trip %d clocks", periods, round_trip)
    dut._log.info("three credits allow one frame every %d clocks (bound %d, symbol period %d); "
                  "two credits would allow one every %d", -(-round_trip // 3), credit_bound, symbol_period,
                  -(-round_trip // 2))
    assert -(-round_trip // 3) <= credit_bound, "credit round trip over the budget"
    assert credit_bound < symbol_period
    for k in (0, 5):
        want, _ = expected_symbol(bench, values[k], full, (1, 1, 1, 1), (16384, 0), 0)
        assert [tuple(b) for b in bench.records[k]["beats"]] == want, f"frame {k} differs"
    dut._log.info("first and last saturated records bit-exact")


def model_pilots(bench, values, ant_use, exponents):
    """Pilot pairs of one frame from the verification model's combiner and divider."""
    bins = [k % bench.n for k in bench.pilots] + [(k + 1) % bench.n for k in bench.pilots]
    y_re = np.array([[int(values[a][b].real) for b in bins] for a in range(ANTENNAS)], dtype=np.int64)
    y_im = np.array([[int(values[a][b].imag) for b in bins] for a in range(ANTENNAS)], dtype=np.int64)
    h_re = np.array([[int(bench.chan[a][b].real) for b in bins] for a in range(ANTENNAS)], dtype=np.int64)
    h_im = np.array([[int(bench.chan[a][b].imag) for b in bins] for a in range(ANTENNAS)], dtype=np.int64)
    weights = [eq_model.weight(code) for code in bench.noise]
    used = [a for a in range(ANTENNAS) if (ant_use >> a) & 1]
    z_re, z_im, d = eq_model.combine(y_re, y_im, exponents, h_re, h_im, bench.exp_chan, weights, used)
    x_re, x_im, _ = eq_model.divide(z_re, z_im, d)
    count = len(bench.pilots)
    return [(i, int(x_re[i]), int(x_im[i]), int(x_re[count + i]), int(x_im[count + i])) for i in range(count)]


def clip(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, round(value)))


def received_frame(rng, bench, symbols, exponents, snr_db=30.0):
    """Bins Y = 4 H x 2^(e_c - e_d) plus noise for unit-energy QPSK x, pilots +-1 on the pilot pairs."""
    sigma = 4000.0 * 10 ** (-snr_db / 20) / 2**0.5
    pilot_sign = {}
    for k in bench.pilots:
        pilot_sign[k % bench.n], pilot_sign[(k + 1) % bench.n] = 1.0, -1.0
    frame = []
    for a in range(ANTENNAS):
        scale = 4.0 * 2.0 ** (bench.exp_chan[a] - exponents[a])
        row = []
        for b in range(bench.n):
            x = pilot_sign.get(b, symbols[b])
            noise = complex(rng.gauss(0, sigma), rng.gauss(0, sigma))
            y = scale * (bench.chan[a][b] * x + noise)
            row.append(complex(clip(y.real, 18), clip(y.imag, 18)))
        frame.append(row)
    return frame


@cocotb.test()
async def pilot_values(dut):
    """Pilot beats carry exactly the Q3.12 x of their bins, at receiver levels and with 16 pairs across the band."""
    rng = random.Random(31)
    fft_log2 = 9
    n = 1 << fft_log2
    pilots = [-199, -173, -147, -121, -95, -69, -43, -17, 10, 36, 62, 88, 114, 140, 166, 192]
    bench = Bench(dut, rng, fft_log2=fft_log2, half=200, pilots=pilots, exp_chan=[2, 1, 3, 2][:ANTENNAS], cfg_slot=3)
    await bench.start()
    gains = [6000, 4000, 7000, 3000][:ANTENNAS]
    channel = [[complex(clip(g * rng.gauss(0, 0.5), 16), clip(g * rng.gauss(0, 0.5), 16)) for _ in range(n)]
               for g in gains]
    noise = [(5 << 11) | 2000, (4 << 11) | 1900, (6 << 11) | 1500, (2 << 11) | 1200][:ANTENNAS]
    bench.set_bank(1, channel, noise)
    await Timer(1000, unit="ns")
    full = (1 << ANTENNAS) - 1
    plan = [(full, (2, 1, 3, 2), 30.0), (full, (3, 0, 3, 1), 30.0), (full & 0x5, (2, 1, 3, 2), 20.0),
            (full, (1, 2, 4, 3), 40.0), (full & 0x6, (2, 1, 3, 2), 10.0), (full, (2, 1, 3, 2), 30.0)]
    sent = []
    qpsk = [complex(i, q) / 2 ** 0.5 for i in (-1, 1) for q in (-1, 1)]
    for s, (mask, exponents, snr_db) in enumerate(plan):
        exponents = exponents[:ANTENNAS]
        symbols = [rng.choice(qpsk) for _ in range(n)]
        values = received_frame(rng, bench, symbols, exponents, snr_db)
        desc = desc_word(1, s, last=int(s == len(plan) - 1), ant_use=mask, exponents=exponents + (0,) * (4 - ANTENNAS),
                         slot=bench.cfg_slot)
        await bench.send_frame(desc, values, list(range(ANTENNAS)))
        sent.append((values, mask, exponents))
        dut._log.info("frame %d sent: antenna mask 0x%x, %.0f dB", s, mask, snr_db)
    for _ in range(20000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == len(plan) and bench.credits == 3:
            break
    assert len(bench.pilot_frames) == len(plan), f"{len(bench.pilot_frames)} pilot frames for {len(plan)} data frames"
    for s, ((values, mask, exponents), frame) in enumerate(zip(sent, bench.pilot_frames)):
        assert frame["burst"] == 1 and frame["symbol"] == s, frame
        _, want = expected_symbol(bench, values, mask, exponents, (16384, 0), 0)
        got = [tuple(p) for p in frame["pairs"]]
        assert got == [tuple(p) for p in want], f"symbol {s}: pilots differ from the reference x"
        assert got == model_pilots(bench, values, mask, exponents), f"symbol {s}: pilots differ from the model x"
        level = float(np.median([abs(complex(p[1], p[2])) for p in got] + [abs(complex(p[3], p[4])) for p in got]))
        dut._log.info("symbol %d: %d pilot pairs equal the x of both references, median magnitude %.0f", s,
                      len(got), level)
        assert 3000 < level < 5500, "pilots are not at the unit level of Q3.12"


@cocotb.test()
async def credit_contexts(dut):
    """Four frames in the unit at once, each credit returned once in the context of its frame, live ones first."""
    rng = random.Random(64)
    bench = Bench(dut, rng)
    bench.credits = 4
    bench.max_credits = 4
    await bench.start()
    chan = make_channel(rng, bench.n, [8000] * ANTENNAS)
    noise = [(12 << 11) | 1000] * ANTENNAS
    bench.set_bank(1, chan, noise)
    exps = ref.pack([(1, 4)] * ANTENNAS)
    words = ref.pack([(v, 16) for v in reversed(noise)])
    dut.bank_valid_i.value = 0b11
    dut.bank_ready_i.value = 0b11
    dut.bank_replay_i.value = 0b01
    dut.bank_burst_i.value = (2 << 8) | 1
    dut.bank_exp_i.value = (exps << (4 * ANTENNAS)) | exps
    dut.noise_var_i.value = (words << (16 * ANTENNAS)) | words
    bench.exp_chan = [1] * ANTENNAS
    await Timer(1000, unit="ns")
    full = (1 << ANTENNAS) - 1
    used = list(range(ANTENNAS))

    # A replay CES frame returns a replay credit
    await bench.send_frame(desc_word(1, 0, kind=KIND_CES1, replay=1), random_frame(rng, bench.n), used)
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    assert bench.returned == [0, 1], bench.returned
    dut._log.info("replay CES frame returned a replay credit")

    # Replay records held at the output, live frames with emit = 0 behind them
    bench.ready_rate = 0.0
    frames = {}
    for s in range(2):
        bench.corr_plan[s] = ((16384, 0), 0, 30 + s)
    for s in range(2):
        frames[s] = random_frame(rng, bench.n)
        await bench.send_frame(desc_word(1, s, replay=1, last=int(s == 1), ant_use=full, exponents=(1, 1, 1, 1)),
                               frames[s], used)
        await bench.send_frame(desc_word(2, s, emit=0, ant_use=full, exponents=(1, 1, 1, 1)),
                               random_frame(rng, bench.n), used)
    for _ in range(1500):
        await FallingEdge(dut.clk_i)
    assert bench.credits == 2 and bench.returned == [2, 1], (bench.credits, bench.returned)
    assert len(bench.pilot_frames) == 4 and not bench.records
    dut._log.info("four data frames in the unit, the live slots freed while the replay records are held")

    # Release the output
    bench.ready_rate = 1.0
    for _ in range(3000):
        await FallingEdge(dut.clk_i)
        if bench.credits == 4:
            break
    assert bench.credits == 4, f"{bench.credits} credits back"
    assert bench.taken == [2, 3] and bench.returned == [2, 3], (bench.taken, bench.returned)
    assert [(r["burst"], r["symbol"]) for r in bench.records] == [(1, 0), (1, 1)]
    for s in range(2):
        want, _ = expected_symbol(bench, frames[s], full, (1, 1, 1, 1), (16384, 0), 0)
        assert [tuple(b) for b in bench.records[s]["beats"]] == want, f"replay record {s} differs"
    dut._log.info("replay records bit-exact, two live and three replay credits returned in their contexts")


def held(bench, context):
    return bench.taken[context] - bench.returned[context]


@cocotb.test()
async def live_beside_replay(dut):
    """Output taking one beat in two: live frames never wait on replay records, every record exact and in order."""
    rng = random.Random(91)
    bench = Bench(dut, rng)
    bench.max_credits = 1 << 30
    bench.corr_delay = 40
    await bench.start()
    chan = make_channel(rng, bench.n, [8000] * ANTENNAS)
    noise = [(12 << 11) | 1000] * ANTENNAS
    bench.set_bank(1, chan, noise)
    exps = ref.pack([(1, 4)] * ANTENNAS)
    words = ref.pack([(v, 16) for v in reversed(noise)])
    dut.bank_valid_i.value = 0b11
    dut.bank_ready_i.value = 0b11
    dut.bank_replay_i.value = 0b01
    dut.bank_burst_i.value = (2 << 8) | 1
    dut.bank_exp_i.value = (exps << (4 * ANTENNAS)) | exps
    dut.noise_var_i.value = (words << (16 * ANTENNAS)) | words
    bench.exp_chan = [1] * ANTENNAS
    await Timer(1000, unit="ns")

    # N = 128, CP = 8, two antennas at R = 4, as the block-mode slot rule allows
    lanes = [0, 1]
    mask = 0b0011
    period = (bench.n + 8) * 4
    span = bench.n * len(lanes)
    replay_symbols, live_symbols = 6, 10
    replay_frames = [random_frame(rng, bench.n) for _ in range(replay_symbols)]
    live_frames = [random_frame(rng, bench.n) for _ in range(live_symbols)]
    for s in range(max(replay_symbols, live_symbols)):
        bench.corr_plan[s] = ((16384, 0), 0, 30 + s)

    def descriptor(replay, s):
        count = replay_symbols if replay else live_symbols
        return desc_word(1 if replay else 2, s, replay=replay, last=int(s == count - 1), ant_use=mask,
                         exponents=(1, 1, 1, 1))

    async def send(replay, s):
        values = replay_frames[s] if replay else live_frames[s]
        await bench.send_frame(descriptor(replay, s), values, lanes, wait_credit=False)

    # Fill every slot behind a held output: two replay records, then three live ones
    dut._log.info("output held: replay symbols 0 and 1, then live symbols 0 to 2")
    bench.ready_rate = 0.0
    for replay, s in [(1, 0), (1, 1), (0, 0), (0, 1), (0, 2)]:
        await send(replay, s)
    for _ in range(800):
        await FallingEdge(dut.clk_i)
    assert len(bench.pilot_frames) == 5 and not bench.records and not bench.credit_log, \
        (len(bench.pilot_frames), len(bench.records), bench.credit_log)
    assert held(bench, 0) == 3 and held(bench, 1) == 2

    # Release the output at one beat in two
    dut._log.info("output takes one beat in two")
    bench.ready_alternate = True
    for _ in range(3000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == 5:
            break
    order = [(r["burst"], r["symbol"]) for r in bench.records]
    assert order == [(1, 0), (2, 0), (2, 1), (2, 2), (1, 1)], order
    contexts = [c for _, c in bench.credit_log]
    assert contexts[:4] == [1, 0, 0, 0], bench.credit_log
    dut._log.info("records left as %s, the live credits came back before the waiting replay record", order)

    # Scheduler model: live frames due every symbol period, replay frames in the free slots. The
    # transform takes one frame at a time and delivers its first bin one frame span after the request.
    requested = list(bench.taken)
    queue = deque()
    requests = []
    waits = []

    def holding(context):
        return requested[context] - bench.returned[context]

    async def drive():
        while True:
            while not queue:
                await FallingEdge(dut.clk_i)
            at, replay, s = queue.popleft()
            while bench.cycle_now() < at:
                await FallingEdge(dut.clk_i)
            await send(replay, s)

    driver = cocotb.start_soon(drive())
    origin = bench.cycle_now() + 10
    free_at = origin
    next_live, next_replay = 3, 2
    while next_live < live_symbols or next_replay < replay_symbols:
        now = bench.cycle_now()
        due = origin + (next_live - 3) * period if next_live < live_symbols else None
        pick = None
        if now >= free_at and due is not None and now >= due:
            if holding(0) < 3:
                waits.append(now - max(due, free_at))
                pick = (0, next_live)
                next_live += 1
        elif (now >= free_at and next_replay < replay_symbols and holding(1) < 2
              and (due is None or now + span <= due)):
            pick = (1, next_replay)
            next_replay += 1
        if pick is not None:
            requested[pick[0]] += 1
            requests.append((now, *pick))
            queue.append((now + span, *pick))
            free_at = now + span
        await FallingEdge(dut.clk_i)
    dut._log.info("requests after the release (clock, replay, symbol): %s", requests)
    dut._log.info("live credit waits %s", waits)
    assert max(waits) == 0, f"a live frame waited for a credit: {waits}"

    for _ in range(6000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == replay_symbols + live_symbols and held(bench, 0) == 0 and held(bench, 1) == 0:
            break
    assert len(bench.records) == replay_symbols + live_symbols, f"{len(bench.records)} records"
    assert held(bench, 0) == 0 and held(bench, 1) == 0, (bench.taken, bench.returned)
    assert not bench.truncated
    for burst, frames in ((1, replay_frames), (2, live_frames)):
        records = [r for r in bench.records if r["burst"] == burst]
        assert [r["symbol"] for r in records] == list(range(len(frames))), f"burst {burst} out of order"
        for s, rec in enumerate(records):
            want, _ = expected_symbol(bench, frames[s], mask, (1, 1, 1, 1), (16384, 0), 0)
            assert [tuple(b) for b in rec["beats"]] == want, f"burst {burst} symbol {s} differs"
            assert rec["first"] == int(s == 0) and rec["last"] == int(s == len(frames) - 1)
    assert sorted((d["burst"], d["replay"]) for d in bench.done) == [(1, 1), (2, 0)], bench.done
    driver.cancel()
    order = [(r["burst"], r["symbol"]) for r in bench.records]
    dut._log.info("%d records bit-exact, each burst in symbol order, output order %s", len(order), order)


async def run_recut_after_other_record(dut, none_valid):
    """Cut burst 1 at symbol 2 once its records are out, issue a record of burst 2, then cut burst 1 again.

    The abort record of burst 9 is held at the output, so the satisfied abort
    of burst 1 waits while burst 2 issues its record in the same context. The
    second cut keeps symbol 0 only, or no symbol with `none_valid` set.
    """
    rng = random.Random(58)
    bench = Bench(dut, rng, half=20, pilots=[-15, -6, 5, 14], cfg_slot=1)
    await bench.start()
    channel = make_channel(rng, bench.n, [8000] * ANTENNAS)
    noise = [(12 << 11) | 1000] * ANTENNAS
    bench.set_bank(1, channel, noise)

    # Give burst 2 the second bank
    noise_word = ref.pack([(v, 16) for v in reversed(noise)])
    dut.bank_valid_i.value = 3
    dut.bank_ready_i.value = 3
    dut.bank_burst_i.value = (2 << 8) | 1
    dut.noise_var_i.value = (noise_word << (16 * ANTENNAS)) | noise_word
    await Timer(1000, unit="ns")
    full = (1 << ANTENNAS) - 1
    exps = (0, 0, 0, 0)
    for s in range(3):
        bench.corr_plan[s] = ((16384, 0), 0, 30 + s)

    # Send symbols 0 to 2 of burst 1 and let their records out
    bench.ready_rate = 1.0
    for s in range(3):
        await bench.send_frame(desc_word(1, s, ant_use=full, exponents=exps, slot=1), random_frame(rng, bench.n),
                               list(range(ANTENNAS)))
    for _ in range(4000):
        if len(bench.records) == 3:
            break
        await FallingEdge(dut.clk_i)
    assert [(r["burst"], r["symbol"]) for r in bench.records] == [(1, 0), (1, 1), (1, 2)], bench.records

    # Hold the output behind the abort record of burst 9
    bench.ready_rate = 0.0
    await FallingEdge(dut.clk_i)
    await send_cut(bench, 9, 0, 1)
    for _ in range(200):
        if dut.u_eq.abort_busy.value:
            break
        await FallingEdge(dut.clk_i)
    assert dut.u_eq.abort_busy.value, "the abort record of burst 9 never entered the readout"

    # Cut burst 1 at symbol 2, which is due at once but has to wait
    await send_cut(bench, 1, 2, 0)
    await FallingEdge(dut.clk_i)
    assert dut.u_eq.abort_found.value and int(dut.u_eq.abort_burst.value) == 1, "the first cut is not due"
    dut._log.info("cut of burst 1 at symbol 2 due behind the held abort record of burst 9")

    # Issue the record of burst 2 in the live context
    await bench.send_frame(desc_word(2, 0, last=1, ant_use=full, exponents=exps, slot=1),
                           random_frame(rng, bench.n), list(range(ANTENNAS)))
    issued = False
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if dut.u_eq.issue_end.value and int(dut.u_eq.issue_burst.value) == 2:
            issued = True
            break
    assert issued, "the record of burst 2 was never issued"
    await FallingEdge(dut.clk_i)
    assert dut.u_eq.abort_found.value and int(dut.u_eq.abort_burst.value) == 1, "the first cut left its entry"
    dut._log.info("record of burst 2 issued at cycle %d, abort of burst 1 still waiting", bench.cycle_now())

    # Cut burst 1 again, keeping fewer symbols, then free the output
    await send_cut(bench, 1, 0, none_valid)
    for _ in range(50):
        await FallingEdge(dut.clk_i)
    bench.ready_rate = 1.0
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if any(r["burst"] == 1 and r["abort"] for r in bench.records) and bench.credits == 3:
            break
    for _ in range(300):
        await FallingEdge(dut.clk_i)
    summary = [(r["burst"], r["symbol"], r["abort"], r["first"], len(r["beats"])) for r in bench.records]
    dut._log.info("records (burst, symbol, abort, first, beats) %s, burst ends %s", summary, bench.done)

    # Check one abort record naming the second cut, one burst end each, all credits back
    aborts = [r for r in bench.records if r["burst"] == 1 and r["abort"]]
    assert len(aborts) == 1, f"burst 1 left {len(aborts)} abort records, so the burst never closed: {summary}"
    assert aborts[0]["symbol"] == 0 and aborts[0]["first"] == none_valid and not aborts[0]["beats"], summary
    assert [(r["burst"], r["symbol"], r["abort"]) for r in bench.records] == [
        (1, 0, 0), (1, 1, 0), (1, 2, 0), (9, 0, 1), (2, 0, 0), (1, 0, 1)], summary
    assert sorted(d["burst"] for d in bench.done) == [1, 2, 9], bench.done
    done = [d for d in bench.done if d["burst"] == 1][0]
    assert done["replay"] == 0 and done["slot"] == 1, done
    if none_valid:
        assert done["snr"] == 0, done
    assert bench.credits == 3, f"{bench.credits} credits back"


@cocotb.test()
async def recut_fewer_after_other_record(dut):
    """A second cut keeping fewer symbols, after another burst issued a record in the context, still closes the burst."""
    await run_recut_after_other_record(dut, none_valid=0)
    dut._log.info("burst 1 closed once by an abort record at symbol 0")


@cocotb.test()
async def recut_none_after_other_record(dut):
    """A second cut keeping no symbol, after another burst issued a record in the context, closes the burst."""
    await run_recut_after_other_record(dut, none_valid=1)
    dut._log.info("burst 1 closed once by an abort record with none valid")


@cocotb.test()
async def bin_above_60_db(dut):
    """A flat channel at 64 dB per antenna keeps x = Z/D, with D past its former 32-bit limit."""
    rng = random.Random(64)
    bench = Bench(dut, rng)
    await bench.start()
    gains = [complex(8000, 3000), complex(-5000, 7000), complex(6500, -6500), complex(-9000, -1000)][:ANTENNAS]
    noise_word = 29
    channel = [[g] * bench.n for g in gains]
    bench.set_bank(1, channel, [noise_word] * ANTENNAS)
    await Timer(1000, unit="ns")
    snr = 10 * np.log10(min(abs(g) ** 2 for g in gains) / noise_word)
    print(f"flat channel, {snr:.1f} dB per antenna, 256-QAM on every bin", flush=True)

    # Send noise-free 256-QAM symbols, Y = 4 H x
    levels = list(range(-15, 16, 2))
    symbols = 2
    full = (1 << ANTENNAS) - 1
    points = []
    frames = []
    for s in range(symbols):
        x = [complex(rng.choice(levels), rng.choice(levels)) / np.sqrt(170) for _ in range(bench.n)]
        points.append(x)
        values = [[complex(round((4 * g * x[b]).real), round((4 * g * x[b]).imag)) for b in range(bench.n)]
                  for g in gains]
        frames.append(values)
        bench.corr_plan[s] = ((16384, 0), 0, 30 + s)
    for s in range(symbols):
        desc = desc_word(1, s, last=int(s == symbols - 1), ant_use=full)
        await bench.send_frame(desc, frames[s], list(range(ANTENNAS)))
    for _ in range(4000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == symbols and bench.credits == 3:
            break
    assert len(bench.records) == symbols, f"{len(bench.records)} records"
    cpes = [(16384, 0)] * symbols
    check_records(bench, frames, [full] * symbols, cpes, [0] * symbols, [(0, 0, 0, 0)] * symbols, symbols)

    # Compare every data subcarrier with the transmitted point
    largest_d = max(ref.combine_bin([(frames[0][a][1], gains[a], noise_word, 0)])[2] for a in range(ANTENNAS))
    worst = 0.0
    for s, record in enumerate(bench.records):
        for (o_re, o_im, _), k in zip(record["beats"], ref.data_subcarriers(bench.half, bench.pilots)):
            x = points[s][k % bench.n]
            worst = max(worst, abs(o_re - 4096 * x.real), abs(o_im - 4096 * x.imag))
    print(f"reliability of one antenna {largest_d}, largest error {worst:.2f} LSB of Q3.12", flush=True)
    assert worst <= 2, f"output {worst:.2f} LSB from the transmitted point"
