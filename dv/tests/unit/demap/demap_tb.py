"""cocotb tests of hm_demap."""

import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import demap_ref as ref


async def start(dut):
    dut.rst_ni.value = 0
    dut.clk_i.value = 0
    dut.rec_valid_i.value = 0
    dut.rec_i.value = 0
    dut.m_tready_i.value = 1
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())


async def reset(dut, cycles=3):
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def make_record(rng, burst_id, symbol, modulation, beats):
    """Return (input words, expected output beats) of one record."""
    flags = (int(symbol == 0), rng.randint(0, 1), 0, rng.randint(0, 1), rng.randint(0, 1))
    tag, snr = rng.randint(0, 255), rng.randint(0, 255)
    words = [ref.rec_word(1, 0, burst_id, symbol, tag, snr, flags, modulation)]
    expected = [(ref.header_word(burst_id, symbol, tag, snr, *flags), 1, 0)]
    for n in range(beats):
        re, im = rng.randint(-32768, 32767), rng.randint(-32768, 32767)
        if rng.random() < 0.7:
            re, im = rng.randint(-6000, 6000), rng.randint(-6000, 6000)
        rel = rng.choice([0, 1, 16, 160, 1600, rng.randint(0, 65535)])
        last = int(n == beats - 1)
        words.append(ref.rec_word(0, last, burst_id, symbol, tag, snr, flags, modulation, re, im, rel))
        expected.append((ref.pack_lanes(ref.llrs(re, im, rel, modulation)), 0, last))
    return words, expected


async def drive(dut, words, rng, gap=0.2):
    for word in words:
        while rng.random() < gap:
            dut.rec_valid_i.value = 0
            await RisingEdge(dut.clk_i)
        dut.rec_valid_i.value = 1
        dut.rec_i.value = word
        await RisingEdge(dut.clk_i)
        while not dut.rec_ready_o.value:
            await RisingEdge(dut.clk_i)
    dut.rec_valid_i.value = 0


async def collect(dut, count, rng, ready_rate=1.0, limit=20000):
    beats = []
    cycles = 0
    while len(beats) < count:
        await FallingEdge(dut.clk_i)
        ready = int(rng.random() < ready_rate)
        dut.m_tready_i.value = ready
        cycles += 1
        assert cycles < limit, f"only {len(beats)} of {count} beats arrived"
        if dut.m_tvalid_o.value and ready:
            beats.append((int(dut.m_tdata_o.value), int(dut.m_tuser_o.value), int(dut.m_tlast_o.value)))
    return beats, cycles


@cocotb.test()
async def every_modulation(dut):
    """LLRs of every modulation against the fixed-point reference."""
    rng = random.Random(11)
    await start(dut)
    await reset(dut)
    for modulation in range(5):
        words, expected = make_record(rng, 3, modulation, modulation, 300)
        cocotb.start_soon(drive(dut, words, rng, gap=0.0))
        beats, _ = await collect(dut, len(expected), rng)
        for n, (got, want) in enumerate(zip(beats, expected)):
            assert got == want, f"mod {modulation} beat {n}: got {got[0]:012x}/{got[1]}/{got[2]} want {want[0]:012x}/{want[1]}/{want[2]}"
        dut._log.info("modulation %d: %d beats match", modulation, len(beats))


@cocotb.test()
async def float_sign_and_saturation(dut):
    """Reference LLR signs against float max-log, and saturation to 31."""
    rng = random.Random(5)
    await start(dut)
    await reset(dut)
    checked = 0
    for modulation in range(5):
        for _ in range(4000):
            re, im = rng.randint(-9000, 9000), rng.randint(-9000, 9000)
            rel = rng.choice([16, 64, 400])
            fixed = ref.llrs(re, im, rel, modulation, frac_bits=4)
            exact = ref.float_llrs(re, im, rel, modulation)
            for lane, value in enumerate(exact):
                if abs(value) > 0.5:
                    assert (fixed[lane] > 0) == (value > 0) or fixed[lane] == 0, (modulation, re, im, lane)
                    checked += 1
    dut._log.info("sign agreement on %d lanes", checked)
    # Full-scale points saturate at +-31 and never reach -32
    words = [ref.rec_word(1, 0, 1, 0, 0, 0, (1, 0, 0, 0, 0), 4)]
    expected = [(ref.header_word(1, 0, 0, 0, 1, 0, 0, 0, 0), 1, 0)]
    for n, (re, im) in enumerate([(32767, -32768), (-32768, 32767), (4096, -4096)]):
        last = int(n == 2)
        words.append(ref.rec_word(0, last, 1, 0, 0, 0, (1, 0, 0, 0, 0), 4, re, im, 65535))
        lanes = ref.llrs(re, im, 65535, 4)
        assert max(abs(v) for v in lanes) == 31
        expected.append((ref.pack_lanes(lanes), 0, last))
    cocotb.start_soon(drive(dut, words, rng, gap=0.0))
    beats, _ = await collect(dut, len(expected), rng)
    assert beats == expected


@cocotb.test()
async def framing_and_backpressure(dut):
    """Records with abort, none valid and random backpressure keep their framing."""
    rng = random.Random(7)
    await start(dut)
    await reset(dut)
    words, expected = [], []
    for symbol in range(6):
        w, e = make_record(rng, 9, symbol, rng.randint(0, 4), rng.randint(1, 40))
        words += w
        expected += e
    for first in (0, 1):
        words.append(ref.rec_word(1, 1, 9, 5 * (1 - first), 7, 0, (first, 1, 1, 0, 0), 2))
        expected.append((ref.header_word(9, 5 * (1 - first), 7, 0, first, 1, 1, 0, 0), 1, 1))
    cocotb.start_soon(drive(dut, words, rng, gap=0.3))
    beats, _ = await collect(dut, len(expected), rng, ready_rate=0.4)
    assert beats == expected
    assert (beats[-1][0] >> 39) & 1 == 1 and (beats[-2][0] >> 39) & 1 == 0
    dut._log.info("%d beats framed correctly under backpressure", len(beats))


@cocotb.test()
async def full_rate(dut):
    """One beat per clock when the output is always ready."""
    rng = random.Random(3)
    await start(dut)
    await reset(dut)
    words, expected = make_record(rng, 2, 1, 3, 500)
    cocotb.start_soon(drive(dut, words, rng, gap=0.0))
    beats, cycles = await collect(dut, len(expected), rng)
    assert beats == expected
    assert cycles <= len(expected) + 12, f"{cycles} clocks for {len(expected)} beats"
    dut._log.info("%d beats in %d clocks", len(expected), cycles)


@cocotb.test()
async def reset_mid_record(dut):
    """tvalid is low in reset, and the record after it arrives whole."""
    rng = random.Random(9)
    await start(dut)
    await reset(dut)
    words, _ = make_record(rng, 4, 2, 2, 200)
    driver = cocotb.start_soon(drive(dut, words, rng, gap=0.0))
    for _ in range(60):
        dut.m_tready_i.value = int(rng.random() < 0.5)
        await RisingEdge(dut.clk_i)
    driver.cancel()
    dut.rec_valid_i.value = 0
    dut.rst_ni.value = 0
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        assert not dut.m_tvalid_o.value, "tvalid high in reset"
        assert not dut.rec_ready_o.value, "ready high in reset"
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    words, expected = make_record(rng, 5, 0, 1, 30)
    cocotb.start_soon(drive(dut, words, rng, gap=0.0))
    beats, _ = await collect(dut, len(expected), rng, ready_rate=0.7)
    assert beats == expected
    dut._log.info("record after reset arrived whole, %d beats", len(beats))
