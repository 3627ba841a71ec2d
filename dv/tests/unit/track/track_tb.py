"""Directed tests of hm_track against the reference of its specification."""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import track_ref
from chest_ref import seq_bit
from hm_model import track as track_model
from hm_structs import CORR, DESC, KIND_DATA, PILOT

CLOCK_NS = 10
LATENCY = 57
FRAME_GAP = 80


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.outputs = []

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.pilot_valid_i.value = 0
        dut.pilot_desc_valid_i.value = 0
        dut.pilot_i.value = 0
        dut.pilot_desc_i.value = 0
        dut.cfg_slots_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            self.clock += 1
            assert int(self.dut.upd_valid_o.value) == 0, "update sent while the loop is open"
            if self.dut.rst_ni.value == 1 and int(self.dut.corr_valid_o.value):
                fields = CORR.unpack(int(self.dut.corr_o.value), signed=("cpe_cos", "cpe_sin"))
                self.outputs.append((self.clock, fields))

    async def frame(self, pairs, symbol, burst=3, replay=0, stop_after=None):
        """Send the pilot beats of one frame, one per clock; return the clock of the last."""
        dut = self.dut
        desc = DESC.pack(replay=replay, burst_id=burst, kind=KIND_DATA, symbol=symbol)
        for index, ((lower_re, lower_im), (upper_re, upper_im)) in enumerate(pairs):
            if stop_after is not None and index == stop_after:
                break
            first = index == 0
            dut.pilot_valid_i.value = 1
            dut.pilot_i.value = PILOT.pack(first=first, last=index == len(pairs) - 1, pair=index,
                                           lower_re=lower_re, lower_im=lower_im,
                                           upper_re=upper_re, upper_im=upper_im)
            dut.pilot_desc_valid_i.value = int(first)
            dut.pilot_desc_i.value = desc if first else 0
            await FallingEdge(dut.clk_i)
        last_clock = self.clock
        dut.pilot_valid_i.value = 0
        dut.pilot_desc_valid_i.value = 0
        return last_clock


def make_pairs(rng, count, symbol, phase, snr_db, amplitude=9000.0):
    """Combined pilot values with per-pair gains, a common phase and noise."""
    polarity = -1 if seq_bit(symbol) else 1
    sigma = amplitude / math.sqrt(2 * 10 ** (snr_db / 10))
    pairs = []
    for _ in range(count):
        gain = amplitude * rng.uniform(0.5, 1.5) * np.exp(1j * phase)
        values = []
        for sign in (polarity, -polarity):
            z = sign * gain + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            values.append((clip(z.real), clip(z.imag)))
        pairs.append(tuple(values))
    return pairs


def clip(value):
    return int(max(-32768, min(32767, round(value))))


def check(expect, fields, label):
    got = (fields["cpe_cos"], fields["cpe_sin"], fields["snr"])
    want = (expect["cos"], expect["sin"], expect["snr"])
    assert got == want, f"{label}: read {got}, expected {want}"
    assert fields["slope"] == 0


@cocotb.test()
async def cpe_and_snr(dut):
    """Bit-exact phasor and SNR code for 1 to 16 pairs, latency and order."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(3)
    sent = []
    for symbol in range(40):
        count = (1, 2, 4, 8, 16)[symbol % 5]
        phase = rng.uniform(-math.pi, math.pi)
        snr_db = rng.uniform(5.0, 40.0)
        pairs = make_pairs(rng, count, symbol, phase, snr_db)
        last_clock = await bench.frame(pairs, symbol, replay=symbol % 2)
        expect = track_ref.correction(pairs, symbol)
        sign = -1 if seq_bit(symbol) else 1
        vector = sign * sum(complex(lr - ur, li - ui) for (lr, li), (ur, ui) in pairs)
        expect["exact"] = math.atan2(vector.imag, vector.real)
        sent.append((symbol, phase, snr_db, count, last_clock, expect))
        for _ in range(FRAME_GAP):
            await FallingEdge(dut.clk_i)
    assert len(bench.outputs) == len(sent), f"{len(bench.outputs)} results for {len(sent)} frames"
    estimates = []
    for (symbol, phase, snr_db, count, last_clock, expect), (clock, fields) in zip(
            sent, bench.outputs):
        assert fields["symbol"] == symbol and fields["burst_id"] == 3
        assert fields["replay"] == symbol % 2
        assert clock - last_clock == LATENCY, f"symbol {symbol}: latency {clock - last_clock}"
        check(expect, fields, f"symbol {symbol}")
        error = math.remainder(math.atan2(fields["cpe_sin"], fields["cpe_cos"]) + expect["exact"],
                               2 * math.pi)
        assert abs(error) < 2e-3, f"symbol {symbol}: phasor off by {error:.4f} rad"
        if count == 16:
            estimates.append(fields["snr"] / 4 - snr_db)
        print(f"symbol {symbol}: {count} pairs, phase {phase:+.3f}, snr {snr_db:.1f} dB, "
              f"code {fields['snr']}", flush=True)
    print(f"latency {LATENCY} clocks, SNR error at 16 pairs {np.mean(estimates):+.2f} dB mean",
          flush=True)
    assert abs(np.mean(estimates)) < 1.5


@cocotb.test()
async def special_values(dut):
    """All-zero pilots, noise-free pilots and full-scale values."""
    bench = Bench(dut)
    await bench.start()
    cases = [
        ("zero", [((0, 0), (0, 0))] * 4, 0),
        ("noise free", [((12000, -5000), (-12000, 5000))] * 8, 1),
        ("full scale", [((32767, -32768), (-32768, 32767))] * 16, 4),
        ("anti", [((1000, 0), (1000, 0))] * 2, 5),
        ("cancelling pairs", [((600, 0), (-400, 0)), ((-500, 0), (500, 0))], 2),
        ("cancelling pairs, negative polarity", [((0, 700), (0, -300)), ((0, -500), (0, 500))], 6),
    ]
    results = {}
    for label, pairs, symbol in cases:
        await bench.frame(pairs, symbol)
        for _ in range(FRAME_GAP):
            await FallingEdge(dut.clk_i)
        check(track_ref.correction(pairs, symbol), bench.outputs[-1][1], label)
        results[label] = bench.outputs[-1][1]
        print(f"{label}: {bench.outputs[-1][1]}", flush=True)
    assert results["full scale"]["snr"] == 255
    assert results["anti"]["snr"] == 0

    # A zero pilot vector gives exactly the unit phasor, whatever its SNR code
    for label in ("zero", "anti", "cancelling pairs", "cancelling pairs, negative polarity"):
        fields = results[label]
        assert (fields["cpe_cos"], fields["cpe_sin"]) == (16384, 0), f"{label}: phasor is not (16384, 0)"
    assert results["cancelling pairs"]["snr"] > 0, "the cancelling case must keep a nonzero SNR code"


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of a frame's pilots, then a frame from the first clock."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(9)
    pairs = make_pairs(rng, 16, 7, 0.4, 20.0)
    print("reset after eight of sixteen pilot beats", flush=True)
    await bench.frame(pairs, 7, stop_after=8)
    await bench.reset()
    for _ in range(FRAME_GAP):
        await FallingEdge(dut.clk_i)
    assert not bench.outputs, "a result left for a frame cut by the reset"
    print("reset while a result is in the pipeline", flush=True)
    await bench.frame(pairs, 7)
    for _ in range(20):
        await FallingEdge(dut.clk_i)
    await bench.reset()
    for _ in range(FRAME_GAP):
        await FallingEdge(dut.clk_i)
    assert not bench.outputs, "a result left after the reset"
    print("frame from the first clock after reset", flush=True)
    await bench.reset()
    await bench.frame(pairs, 7)
    for _ in range(FRAME_GAP):
        await FallingEdge(dut.clk_i)
    assert len(bench.outputs) == 1
    check(track_ref.correction(pairs, 7), bench.outputs[0][1], "after reset")


@cocotb.test()
async def receiver_levels(dut):
    """Q3.12 pilots at the unit level: phasor and SNR code equal both the reference and the model."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(17)
    sent = []
    for symbol in range(300):
        count = int(rng.integers(1, 17))
        pairs = make_pairs(rng, count, symbol, rng.uniform(-math.pi, math.pi), rng.uniform(10.0, 45.0),
                           amplitude=4096.0)
        await bench.frame(pairs, symbol)
        sent.append((symbol, pairs))
        for _ in range(FRAME_GAP):
            await FallingEdge(dut.clk_i)
    assert len(bench.outputs) == len(sent), f"{len(bench.outputs)} results for {len(sent)} frames"
    codes = []
    for (symbol, pairs), (_, fields) in zip(sent, bench.outputs):
        check(track_ref.correction(pairs, symbol), fields, f"symbol {symbol}")
        lower_re, lower_im, upper_re, upper_im = ([p[side][part] for p in pairs] for side in (0, 1) for part in (0, 1))
        model = track_model.correction(lower_re, lower_im, upper_re, upper_im, symbol)
        assert fields["snr"] == model.snr, f"symbol {symbol}: SNR code {fields['snr']}, model {model.snr}"
        assert (fields["cpe_cos"], fields["cpe_sin"]) == (model.cpe_cos, model.cpe_sin), f"symbol {symbol}: phasor"
        codes.append(fields["snr"])
        pilot_power = sum((lr - ur) ** 2 + (li - ui) ** 2 for (lr, li), (ur, ui) in pairs)
        noise_power = sum((lr + ur) ** 2 + (li + ui) ** 2 for (lr, li), (ur, ui) in pairs)
        if 0 < fields["snr"] < 255:
            exact = 10 * math.log10((pilot_power - noise_power) / (2 * noise_power))
            assert abs(fields["snr"] / 4 - exact) <= 0.26, f"symbol {symbol}: code {fields['snr']} for {exact:.3f} dB"
        if symbol % 50 == 0:
            print(f"symbol {symbol}: {len(pairs)} pairs, code {fields['snr']}", flush=True)
    print(f"{len(sent)} frames equal the reference and the model, codes {min(codes)} to {max(codes)} within 0.26 dB "
          "of the exact ratio", flush=True)
