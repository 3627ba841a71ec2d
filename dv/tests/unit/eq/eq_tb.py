"""cocotb testbench of hm_eq with models of hm_fft, hm_chest and hm_track."""

import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import eq_ref as ref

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


def desc_word(burst, symbol, kind=KIND_DATA, last=0, emit=1, ant_use=0xF, exponents=(0, 0, 0, 0), replay=0):
    fields = [(replay, 1), (burst, 8), (0, 2), (kind, 2), (symbol, 10), (last, 1), (emit, 1), (0, 1), (0, 1),
              (ant_use, 4)]
    fields += [(e, 4) for e in reversed(exponents)]
    fields += [(0, 24), (0, 32)]
    return ref.pack(fields)


class Bench:
    def __init__(self, dut, rng, fft_log2=7, half=52, pilots=PILOTS, exp_chan=None):
        self.dut = dut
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

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        for name in ("bin_valid_i", "desc_valid_i", "corr_valid_i", "cut_valid_i", "rec_ready_i", "bin_i", "desc_i",
                     "corr_i", "cut_i", "bank_valid_i", "bank_ready_i", "bank_burst_i", "bank_replay_i",
                     "bank_exp_i", "noise_var_i", "ch_rd_data_i", "active_slot_i"):
            getattr(dut, name).value = 0
        dut.cfg_slots_i.value = cfg_word(self.fft_log2, self.half, self.pilots)
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        for _ in range(3):
            await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.chest())
        cocotb.start_soon(self.track())
        cocotb.start_soon(self.collect())
        cocotb.start_soon(self.count_credits())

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
        pipe = deque([None, None])
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            request = int(dut.ch_rd_bin_o.value) if dut.ch_rd_valid_o.value else None
            pipe.append(request)
            ready = pipe.popleft()
            if ready is not None and self.chan:
                words = [(ref.pack([(int(self.chan[a][ready].real), 16), (int(self.chan[a][ready].imag), 16)]), 32)
                         for a in reversed(range(ANTENNAS))]
                dut.ch_rd_data_i.value = ref.pack(words)

    async def count_credits(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            await ReadOnly()
            if self.dut.credit_o.value:
                self.credits += 1
                assert self.credits <= self.max_credits, "more credits returned than taken"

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
            ready = int(self.rng.random() < self.ready_rate)
            dut.rec_ready_i.value = ready
            if not (dut.rec_valid_o.value and ready):
                continue
            word = int(dut.rec_o.value)
            (header, last, burst, symbol, tag, snr, first, flag_last, aborted, fallback, ant_drop, modulation, re,
             im, rel) = ref.unpack(word, [1, 1, 8, 10, 8, 8, 1, 1, 1, 1, 1, 3, 16, 16, 16])
            if header:
                assert record is None, "header inside a record"
                record = {"burst": burst, "symbol": symbol, "tag": tag, "snr": snr, "first": first,
                          "last": flag_last, "abort": aborted, "ant_drop": ant_drop, "beats": []}
            else:
                assert record is not None, f"data beat outside a record after {len(self.records)} records, word {word:023x}"
                record["beats"].append((ref.signed(re, 16), ref.signed(im, 16), rel))
            if last:
                self.records.append(record)
                record = None

    async def send_frame(self, desc, values, ant_use_list, wait_credit=True):
        """Drive one frame: values[a][bin] complex for the antennas in ant_use_list."""
        dut = self.dut
        while wait_credit and self.credits == 0:
            await FallingEdge(dut.clk_i)
        await FallingEdge(dut.clk_i)
        if wait_credit:
            self.credits -= 1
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
    return 1 + 8 + 2 + 2 + 10 + 1 + 1 + 1 + 1 + 4 + 16 + 24 + 32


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
        desc = desc_word(burst, s, last=int(s == symbols - 1), ant_use=masks[s], exponents=exps[s])
        await bench.send_frame(desc, frames[s], used)
        if cut is not None and s == cut[0]:
            bench.dut.cut_valid_i.value = 1
            bench.dut.cut_i.value = ref.pack([(0, 1), (burst, 8), (cut[1], 10), (cut[2], 1)])
            await FallingEdge(bench.dut.clk_i)
            bench.dut.cut_valid_i.value = 0
    return frames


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
    bench = Bench(dut, rng, exp_chan=[1, 0, 2, 1][:ANTENNAS])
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
    dut._log.info("%d records bit-exact, all credits back", symbols)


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


@cocotb.test()
async def cut_and_abort(dut):
    """A cut keeps symbols up to last_valid and closes the burst with an abort record."""
    rng = random.Random(8)
    bench = Bench(dut, rng)
    await bench.start()
    bench.set_bank(1, make_channel(rng, bench.n, [8000] * ANTENNAS), [(12 << 11) | 1000] * ANTENNAS)
    await Timer(1000, unit="ns")
    symbols = 6
    full = (1 << ANTENNAS) - 1
    masks = [full] * symbols
    cpes = [(16384, 0)] * symbols
    slopes = [0] * symbols
    exps = [(1, 1, 1, 1)] * symbols
    bench.ready_rate = 0.3
    frames = await run_burst(bench, symbols, masks, cpes, slopes, exps, cut=(2, 1, 0))
    for _ in range(20000):
        await FallingEdge(dut.clk_i)
        if len(bench.records) == 3 and bench.credits == 3:
            break
    assert len(bench.records) == 3, [(r["symbol"], r["abort"]) for r in bench.records]
    check_records(bench, frames, masks, cpes, slopes, exps, 2)
    abort = bench.records[2]
    assert abort["abort"] == 1 and abort["symbol"] == 1 and abort["first"] == 0 and abort["beats"] == []
    assert bench.credits == 3, f"{bench.credits} credits back"
    dut._log.info("cut kept symbols 0 and 1, abort record follows")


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
