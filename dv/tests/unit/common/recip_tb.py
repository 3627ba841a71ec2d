"""cocotb bench for hm_recip and hm_normalize."""

import os
import random
from fractions import Fraction

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

import hm_common_model as model
from common_tb import check_flush, reset, start_clock, unsigned

WIDTH = int(os.environ.get("HM_RECIP_WIDTH", "16"))
RECIP_LATENCY = model.recip_latency()
NORMALIZE_LATENCY = 2
ERROR_BOUND = Fraction(5, 8)


async def stream(dut, inputs, value_port, outputs, latency, gap_rate, seed):
    """Drive inputs with random gaps and collect outputs, checking latency and user."""
    rng = random.Random(seed)
    await start_clock(dut)
    dut.in_valid_i.value = 0
    dut.in_user_i.value = 0
    await reset(dut)
    sent_cycle = []
    results = []
    cycle = 0
    next_input = 0
    # The first input goes in the first cycle after the reset
    while len(results) < len(inputs):
        valid = next_input < len(inputs) and (next_input == 0 or rng.random() >= gap_rate)
        if valid:
            getattr(dut, value_port).value = int(inputs[next_input])
            dut.in_user_i.value = next_input & 1
            sent_cycle.append(cycle)
            next_input += 1
        dut.in_valid_i.value = int(valid)
        await ReadOnly()
        if unsigned(dut.out_valid_o):
            index = len(results)
            assert cycle - sent_cycle[index] == latency, f"input {index}: latency {cycle - sent_cycle[index]}"
            assert unsigned(dut.out_user_o) == index & 1, f"input {index}: user bit lost"
            results.append(tuple(unsigned(getattr(dut, port)) for port in outputs))
        cycle += 1
        assert cycle < 3 * len(inputs) + 100, "outputs stopped"
        await FallingEdge(dut.clk_i)
    return results


@cocotb.test()
async def recip_every_divisor(dut):
    """Every normalized divisor, bit-exact with the model and within the error bound."""
    divisors = list(range(1 << (WIDTH - 1), 1 << WIDTH))
    results = await stream(dut, divisors, "d_i", ["q_o"], RECIP_LATENCY, 0.1, 31)
    want = model.recip(np.array(divisors, dtype=np.int64), WIDTH)
    worst = Fraction(0)
    for index, d in enumerate(divisors):
        q = results[index][0]
        assert q == int(want[index]), f"d {d:#x}: got {q:#x}, model {int(want[index]):#x}"
        if d == 1 << (WIDTH - 1):
            assert q == (1 << (WIDTH + 1)) - 1, f"d = 1/2 must saturate, got {q:#x}"
            continue
        # Error in output LSBs against the exact quotient 2^(2W) / d
        error = abs(Fraction(q) - Fraction(1 << (2 * WIDTH), d))
        worst = max(worst, error)
        assert error <= ERROR_BOUND, f"d {d:#x}: error {float(error):.3f} LSB"
    dut._log.info("%d divisors bit-exact, worst error %.3f LSB", len(divisors), float(worst))


@cocotb.test()
async def normalize_values(dut):
    """Zero, every single-bit value and random values."""
    rng = random.Random(41)
    values = [0, (1 << WIDTH) - 1] + [1 << bit for bit in range(WIDTH)]
    values += [rng.getrandbits(WIDTH) >> rng.randint(0, WIDTH) for _ in range(3000)]
    results = await stream(dut, values, "value_i", ["norm_o", "shift_o"], NORMALIZE_LATENCY, 0.2, 43)
    norms, shifts = model.normalize(np.array(values, dtype=np.int64), WIDTH)
    for index, value in enumerate(values):
        got = results[index]
        assert got == (int(norms[index]), int(shifts[index])), f"value {value:#x}: got {got}"
        # Independent check with Python integers
        shift = WIDTH - value.bit_length()
        assert got == ((value << shift) & ((1 << WIDTH) - 1), shift), f"value {value:#x}: got {got}"
    dut._log.info("%d values normalized", len(values))


@cocotb.test()
async def recip_reset_in_flight(dut):
    """Divisors in flight at a reset never come out."""

    def drive(dut):
        dut.d_i.value = 3 << (WIDTH - 2)

    await check_flush(dut, RECIP_LATENCY, drive)


@cocotb.test()
async def normalize_reset_in_flight(dut):
    """Values in flight at a reset never come out."""

    def drive(dut):
        dut.value_i.value = 5

    await check_flush(dut, NORMALIZE_LATENCY, drive)
