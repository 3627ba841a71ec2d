"""Directed tests of hm_fine against its reference and the Cramer-Rao bound."""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer

from hm_common_model import cordic

ANTENNAS = 4
PAIR_BITS = 62
LATENCY = 65
RESULT_FIELDS = [("locked", 1), ("start", 24), ("coarse_offset", 12), ("peak_metric", 16)]
CFG_WIDTH = 274
CFG_FFT_LOG2_SHIFT = CFG_WIDTH - 8 - 4


def pack(fields, values):
    word = 0
    for name, width in fields:
        word = (word << width) | (int(values.get(name, 0)) & ((1 << width) - 1))
    return word


def pack_pair(antenna, lag, last, right, left):
    word = antenna
    word = (word << 11) | lag
    word = (word << 1) | last
    for value in (right[0], right[1], left[0], left[1]):
        word = (word << 12) | (int(value) & 0xFFF)
    return word


def wrap32(value):
    return ((int(value) + (1 << 31)) % (1 << 32)) - (1 << 31)


def fine_ref(right, left, mask, m, n):
    """Reference of the estimate from the pair values of every lag and antenna."""
    half = right.shape[1]
    ants = [a for a in range(ANTENNAS) if (mask >> a) & 1]
    z_re = np.zeros(half, dtype=np.int64)
    z_im = np.zeros(half, dtype=np.int64)
    for a in ants:
        rr, ri = right[a, :, 0], right[a, :, 1]
        lr, li = left[a, :, 0], left[a, :, 1]
        z_re += rr * lr + ri * li
        z_im += ri * lr - rr * li
    x_out, _, angle = cordic(z_re, z_im, np.zeros(half, dtype=np.int64), width=27, stages=16, vectoring=True)
    num = 0
    den = 0
    for j in range(half):
        odd = 2 * j + 1
        kappa = (m * odd) << (31 - n)
        phase = wrap32(int(angle[j]) - kappa) >> 8
        weight = int(x_out[j]) >> 8
        scaled = weight * odd
        num += scaled * phase
        den += scaled * odd
    if den == 0:
        residual, in_range = 0, 0
    else:
        quotient = abs(num << 8) // den
        quotient = -quotient if num < 0 else quotient
        residual = max(min(quotient, (1 << 31) - 1), -(1 << 31))
        in_range = int(abs(residual) <= (1 << (31 - n)))
    freq = wrap32((m << (31 - n)) + residual)
    return {"freq": freq, "residual": residual, "in_range": in_range, "num": num}


def output_of(reference):
    return {key: reference[key] for key in ("freq", "residual", "in_range")}


def training_copy(rng, size):
    half_width = size // 2 - size // 16 - 1
    bits = rng.integers(0, 2, (2, half_width))
    coef = ((1 - 2 * bits[0]) + 1j * (1 - 2 * bits[1])) / math.sqrt(2)
    t = np.arange(size) - (size - 1) / 2
    k = np.arange(1, half_width + 1)
    block = 2 * np.real(np.exp(2j * np.pi * np.outer(t, k) / size)) @ coef
    return block / np.sqrt(np.mean(np.abs(block) ** 2))


def make_pairs(rng, n, eps, snr_db, amplitude=100.0):
    """Pairs of one received training copy, quantized as the capture ring does."""
    size = 1 << n
    half = size // 2
    block = training_copy(rng, size)
    times = np.arange(size)
    noise = amplitude / math.sqrt(10 ** (snr_db / 10))
    right = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
    left = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
    for a in range(ANTENNAS):
        phase = np.exp(2j * np.pi * rng.random())
        x = amplitude * phase * block * np.exp(2j * np.pi * eps * times / size)
        x = x + noise / math.sqrt(2) * (rng.standard_normal(size) + 1j * rng.standard_normal(size))
        q_re = np.clip(np.floor(x.real + 0.5), -512, 511).astype(np.int64)
        q_im = np.clip(np.floor(x.imag + 0.5), -512, 511).astype(np.int64)
        j = np.arange(half)
        right[a, :, 0] = q_re[half + j]
        right[a, :, 1] = q_im[half + j]
        left[a, :, 0] = q_re[half - 1 - j]
        left[a, :, 1] = q_im[half - 1 - j]
    return right, left


class FineBench:
    def __init__(self, dut, n):
        self.dut = dut
        self.n = n
        self.estimates = []
        self.cycle = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.acq_valid_i.value = 0
        dut.acq_i.value = 0
        dut.pair_valid_i.value = 0
        dut.pair_i.value = 0
        dut.abort_i.value = 0
        dut.fine_slot_i.value = 0
        dut.cfg_slots_i.value = self.n << CFG_FFT_LOG2_SHIFT
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk_i)
            self.cycle += 1
            if self.dut.fine_valid_o.value:
                word = int(self.dut.fine_o.value)
                self.estimates.append(
                    (
                        self.cycle,
                        {
                            "in_range": word >> 64,
                            "freq": wrap32((word >> 32) & 0xFFFFFFFF),
                            "residual": wrap32(word & 0xFFFFFFFF),
                        },
                    )
                )

    async def burst(self, right, left, m, mask=0xF, cut_at=None):
        dut = self.dut
        half = right.shape[1]
        await FallingEdge(dut.clk_i)
        dut.acq_valid_i.value = 1
        dut.acq_i.value = pack(RESULT_FIELDS, {"locked": 1, "coarse_offset": m})
        await FallingEdge(dut.clk_i)
        dut.acq_valid_i.value = 0
        await FallingEdge(dut.clk_i)
        for j in range(half):
            if cut_at is not None and j == cut_at:
                dut.pair_valid_i.value = 0
                dut.abort_i.value = 1
                await FallingEdge(dut.clk_i)
                dut.abort_i.value = 0
                return
            word = 0
            for a in range(ANTENNAS):
                word |= pack_pair(a, j, int(j == half - 1), right[a, j], left[a, j]) << (a * PAIR_BITS)
            dut.pair_valid_i.value = mask
            dut.pair_i.value = word
            await FallingEdge(dut.clk_i)
        dut.pair_valid_i.value = 0
        last_pair = self.cycle
        return last_pair

    async def wait_estimate(self, count, limit=2000):
        for _ in range(limit):
            if len(self.estimates) >= count:
                return
            await RisingEdge(self.dut.clk_i)
        raise AssertionError("no estimate")


@cocotb.test()
async def test_mse_20db(dut):
    """N = 256, four antennas, 20 dB: bit-exact estimates and MSE against the bound."""
    n = 8
    size = 1 << n
    trials = 300
    snr_db = 20.0
    rng = np.random.default_rng(20)
    bench = FineBench(dut, n)
    await bench.start()
    errors = []
    latency = None
    for trial in range(trials):
        m = int(rng.integers(-size // 2, size // 2))
        delta = rng.uniform(-0.25, 0.25)
        eps = m / 2 + delta
        right, left = make_pairs(rng, n, eps, snr_db)
        last_pair = await bench.burst(right, left, m)
        await bench.wait_estimate(trial + 1)
        cycle, got = bench.estimates[-1]
        latency = cycle - last_pair
        assert latency == LATENCY, f"trial {trial}: estimate {latency} clocks after the last pair"
        expected = output_of(fine_ref(right, left, 0xF, m, n))
        assert got == expected, f"trial {trial}: {got} differs from the reference {expected}"
        estimate = got["freq"] / 2**32 * size
        errors.append(estimate - eps)
        if trial % 50 == 0:
            dut._log.info("trial %d, offset %.4f, estimate %.4f", trial, eps, estimate)
    mse = float(np.mean(np.square(errors)))
    snr = 10 ** (snr_db / 10)
    bound = 3 * size / (2 * math.pi**2 * snr * (size**2 - 1)) / ANTENNAS
    ratio_db = 10 * math.log10(mse / bound)
    dut._log.info(
        "MSE %.3e, bound %.3e, %.2f dB above the bound over %d trials, estimate %d clocks after the last pair",
        mse,
        bound,
        ratio_db,
        trials,
        latency,
    )
    assert ratio_db <= 2.0, f"MSE {ratio_db:.2f} dB above the bound"


@cocotb.test()
async def test_edges_and_masks(dut):
    """Residuals near the range edge, one and two antennas, and empty pairs, N = 128."""
    n = 7
    size = 1 << n
    rng = np.random.default_rng(7)
    bench = FineBench(dut, n)
    await bench.start()
    cases = [(10, 0.45, 0x1), (-64, -0.45, 0x5), (63, 0.3, 0xF), (0, -0.45, 0x8), (5, 0.0, 0xF)]
    for index, (m, delta, mask) in enumerate(cases):
        right, left = make_pairs(rng, n, m / 2 + delta, 30.0)
        if index == len(cases) - 1:
            right[:] = 0
            left[:] = 0
        await bench.burst(right, left, m, mask=mask)
        await bench.wait_estimate(index + 1)
        got = bench.estimates[-1][1]
        expected = output_of(fine_ref(right, left, mask, m, n))
        estimate = got["freq"] / 2**32 * size
        dut._log.info("coarse %d, residual %.2f, mask %x: estimate %.4f, in range %d", m, delta, mask, estimate, got["in_range"])
        assert got == expected, f"{got} differs from the reference {expected}"
        if index < len(cases) - 1:
            assert abs(estimate - (m / 2 + delta)) < 0.05
            assert got["in_range"] == 1
        else:
            assert got["in_range"] == 0, "pairs without energy must be out of range"


@cocotb.test()
async def test_abort(dut):
    """A cut stream and a reset mid-stream give no estimate, the next burst is exact."""
    n = 7
    rng = np.random.default_rng(9)
    bench = FineBench(dut, n)
    await bench.start()
    right, left = make_pairs(rng, n, 3.1, 30.0)
    await bench.burst(right, left, 6, cut_at=20)
    await ClockCycles(dut.clk_i, 300)
    assert not bench.estimates, "an aborted burst gave an estimate"

    # Reset in mid-stream
    task = cocotb.start_soon(bench.burst(right, left, 6))
    await ClockCycles(dut.clk_i, 30)
    dut.rst_ni.value = 0
    await ClockCycles(dut.clk_i, 3)
    await task
    dut.rst_ni.value = 1
    await ClockCycles(dut.clk_i, 300)
    assert not bench.estimates, "a burst cut by reset gave an estimate"

    await bench.burst(right, left, 6)
    await bench.wait_estimate(1)
    assert bench.estimates[-1][1] == output_of(fine_ref(right, left, 0xF, 6, n))


def full_scale_pairs(rng, n, eps, radius=2047.0):
    """Noise-free pairs on a circle of the largest radius the 12-bit fields hold."""
    size = 1 << n
    half = size // 2
    odd = 2 * np.arange(half) + 1
    right = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
    left = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
    for a in range(ANTENNAS):
        data = 2 * np.pi * rng.random(half)
        turn = np.pi * eps * odd / size
        for values, angle in ((right, data + turn), (left, data - turn)):
            values[a, :, 0] = np.floor(radius * np.cos(angle) + 0.5)
            values[a, :, 1] = np.floor(radius * np.sin(angle) + 0.5)
    return right, left


@cocotb.test()
async def test_full_scale_2048(dut):
    """N = 2048, full-scale pairs near the tracking limit and the largest reachable sums."""
    n = 11
    size = 1 << n
    rng = np.random.default_rng(2048)
    bench = FineBench(dut, n)
    await bench.start()

    # Build the cases, the last one at half a turn in every lag
    cases = []
    for m, delta in ((-731, 0.49), (512, -0.49), (3, 0.45)):
        right, left = full_scale_pairs(rng, n, m / 2 + delta)
        cases.append((f"coarse {m}, residual {delta:+.2f}", m, m / 2 + delta, right, left))
    right = np.zeros((ANTENNAS, size // 2, 2), dtype=np.int64)
    left = np.zeros((ANTENNAS, size // 2, 2), dtype=np.int64)
    right[:, :, :] = -2048
    left[:, :, :] = 2047
    cases.append(("half turn at every lag", 0, None, right, left))

    largest = 0
    for index, (label, m, eps, right, left) in enumerate(cases):
        last_pair = await bench.burst(right, left, m)
        await bench.wait_estimate(index + 1)
        cycle, got = bench.estimates[-1]
        reference = fine_ref(right, left, 0xF, m, n)
        largest = max(largest, abs(reference["num"]))
        dut._log.info(
            "%s: num 2^%.2f, estimate %.4f, in range %d, %d clocks after the last pair",
            label,
            math.log2(abs(reference["num"])),
            got["freq"] / 2**32 * size,
            got["in_range"],
            cycle - last_pair,
        )
        assert got == output_of(reference), f"{label}: {got} differs from the reference {reference}"
        if eps is not None:
            assert got["in_range"] == 1, f"{label}: estimate out of range"
            assert abs(got["freq"] / 2**32 * size - eps) < 1e-3, f"{label}: estimate too far from {eps}"
    assert largest >= 2**60, "no case came near the bound of the numerator"
    assert largest < 2**61, "the numerator passed its stated bound"


@cocotb.test()
async def test_random_pairs(dut):
    """N = 128, random pair values, coarse offsets and masks, and quotients next to the saturation limit."""
    n = 7
    half = (1 << n) // 2
    rng = np.random.default_rng(128)
    bench = FineBench(dut, n)
    await bench.start()
    cases = []
    for _ in range(120):
        right = rng.integers(-512, 512, (ANTENNAS, half, 2))
        left = rng.integers(-512, 512, (ANTENNAS, half, 2))
        cases.append((int(rng.integers(-half, half)), int(rng.integers(1, 16)), right, left))

    # Put every weight in lag 0 near half a turn, which brings the quotient
    # within 2^15 of the saturation limit 2^31, with and without a small lag 1
    for extra in (0, 7):
        right = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
        left = np.zeros((ANTENNAS, half, 2), dtype=np.int64)
        right[:, 0, 0] = -2048
        left[:, 0, 0] = 2047
        right[:, 1, 0] = extra
        left[:, 1, 0] = extra
        cases.append((0, 0xF, right, left))

    for index, (m, mask, right, left) in enumerate(cases):
        last_pair = await bench.burst(right, left, m, mask=mask)
        await bench.wait_estimate(index + 1)
        cycle, got = bench.estimates[-1]
        expected = output_of(fine_ref(right, left, mask, m, n))
        if index % 20 == 0 or index >= len(cases) - 2:
            dut._log.info("case %d: coarse %d, mask %x, residual %d, in range %d", index, m, mask, got["residual"], got["in_range"])
        assert got == expected, f"case {index}: {got} differs from the reference {expected}"
        assert cycle - last_pair == LATENCY, f"case {index}: estimate {cycle - last_pair} clocks after the last pair"
