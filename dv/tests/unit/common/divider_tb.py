"""cocotb bench for hm_divider against Python integer division."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

import hm_common_model as model
from common_tb import reset, signed, start_clock, unsigned

WIDTH = int(os.environ.get("HM_DIVIDER_WIDTH", "32"))
CYCLES = model.divider_cycles(WIDTH)


def truncated(dividend, divisor):
    """Quotient rounded toward zero, from Python's floor division."""
    quotient = abs(dividend) // divisor
    return -quotient if dividend < 0 else quotient


def cases(rng, count):
    low = -(1 << (WIDTH - 1))
    high = (1 << (WIDTH - 1)) - 1
    top = (1 << WIDTH) - 1
    dividends = [low, low + 1, -1, 0, 1, high, -7, 7]
    divisors = [1, 2, 3, 7, top, top - 1, 1 << (WIDTH - 1), high]
    pairs = [(a, b) for a in dividends for b in divisors]
    for _ in range(count):
        a = rng.randint(low, high) >> rng.randint(0, WIDTH - 1)
        b = rng.randint(1, top) >> rng.randint(0, WIDTH - 1)
        pairs.append((a, max(b, 1)))
    return pairs


async def divide(dut, dividend, divisor):
    """Start one division at a falling edge and wait for done_o.

    Returns the quotient and the number of clocks from the start cycle to
    the done_o cycle, at the falling edge of the done_o cycle so that the
    caller can start again in that cycle. Registered outputs are read right
    at the falling edge, where they are settled.
    """
    dut.start_i.value = 1
    dut.dividend_i.value = dividend
    dut.divisor_i.value = divisor
    clocks = 0
    while True:
        await FallingEdge(dut.clk_i)
        dut.start_i.value = 0
        clocks += 1
        if unsigned(dut.done_o):
            assert unsigned(dut.busy_o) == 0, "busy_o high with done_o"
            return signed(dut.quotient_o), clocks
        assert unsigned(dut.busy_o) == 1, "busy_o low before done_o"
        assert clocks <= CYCLES + 2, "done_o never came"


@cocotb.test()
async def quotients(dut):
    """Signed dividends, full-range divisors, back-to-back starts."""
    rng = random.Random(51)
    await start_clock(dut)
    dut.start_i.value = 0
    dut.dividend_i.value = 0
    dut.divisor_i.value = 1
    await reset(dut)
    pairs = cases(rng, 400)
    negative = 0
    for index, (dividend, divisor) in enumerate(pairs):
        # Start again in the cycle of done_o, or after an idle gap
        if index and rng.random() < 0.5:
            await FallingEdge(dut.clk_i)
        quotient, clocks = await divide(dut, dividend, divisor)
        want = truncated(dividend, divisor)
        assert quotient == want, f"{dividend} / {divisor}: got {quotient}, expected {want}"
        assert clocks == CYCLES, f"{dividend} / {divisor}: done after {clocks} clocks"
        assert model.divide(dividend, divisor) == want
        negative += dividend < 0
    dut._log.info("%d divisions right, %d with negative dividends", len(pairs), negative)
    dut._log.info("every division took %d clocks", CYCLES)


@cocotb.test()
async def reset_mid_division(dut):
    """A reset drops the division in flight, and a start right after it works."""
    await start_clock(dut)
    dut.start_i.value = 0
    await reset(dut)
    dut.start_i.value = 1
    dut.dividend_i.value = -(1 << (WIDTH - 2))
    dut.divisor_i.value = 7
    await FallingEdge(dut.clk_i)
    dut.start_i.value = 0
    for _ in range(WIDTH // 2):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 0
    await ReadOnly()
    assert unsigned(dut.busy_o) == 0 and unsigned(dut.done_o) == 0, "busy or done held in reset"
    await FallingEdge(dut.clk_i)
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dividend = -(1 << (WIDTH - 2)) + 3
    quotient, clocks = await divide(dut, dividend, 7)
    assert quotient == truncated(dividend, 7), f"got {quotient}"
    dut._log.info("division after reset gave %d in %d clocks", quotient, clocks)
