"""cocotb bench for hm_radix4_step against Python integer division."""

import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from common_tb import CLOCK_NS, unsigned

WIDTH = int(os.environ.get("HM_RADIX4_WIDTH", "35"))
DIVISOR_LIMIT = 1 << (WIDTH - 2)


async def start(dut):
    """Start the clock with every input low."""
    dut.load_i.value = 0
    dut.divisor_i.value = 0
    dut.remainder_i.value = 0
    dut.bits_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    await FallingEdge(dut.clk_i)


async def load(dut, divisor):
    """Load a divisor at one rising edge and leave load_i low after it."""
    dut.load_i.value = 1
    dut.divisor_i.value = divisor
    await FallingEdge(dut.clk_i)
    dut.load_i.value = 0
    dut.divisor_i.value = (divisor * 7 + 1) % DIVISOR_LIMIT


async def step(dut, remainder, bits):
    """Present one remainder and two bits, and return the digit and the new remainder."""
    dut.remainder_i.value = remainder
    dut.bits_i.value = bits
    await ReadOnly()
    result = unsigned(dut.digit_o), unsigned(dut.remainder_o)
    await FallingEdge(dut.clk_i)
    return result


def random_divisor(rng):
    """A non-zero divisor below the limit, of random size."""
    return max(1, rng.randrange(DIVISOR_LIMIT) >> rng.randrange(WIDTH - 2))


@cocotb.test()
async def single_steps(dut):
    """Each step gives floor((4 r + b) / d) and its remainder, for every r below d."""
    rng = random.Random(41)
    await start(dut)
    picks = [1, 2, 3, 5, DIVISOR_LIMIT - 1, DIVISOR_LIMIT // 2, DIVISOR_LIMIT // 3 + 1]
    picks += [random_divisor(rng) for _ in range(60)]
    checked = 0
    for divisor in picks:
        await load(dut, divisor)
        assert unsigned(dut.divisor_o) == divisor, f"divisor_o {unsigned(dut.divisor_o)}, loaded {divisor}"
        remainders = {0, divisor - 1, divisor // 2, divisor // 4}
        remainders.update(rng.randrange(divisor) for _ in range(6))
        for remainder in sorted(remainders):
            for bits in range(4):
                digit, rest = await step(dut, remainder, bits)
                want = divmod(4 * remainder + bits, divisor)
                assert (digit, rest) == want, (
                    f"d {divisor}, r {remainder}, b {bits}: got {(digit, rest)}, expected {want}"
                )
                checked += 1
    dut._log.info("%d steps exact over %d divisors", checked, len(picks))


@cocotb.test()
async def chained_division(dut):
    """Steps fed back through a register divide a dividend two bits per clock."""
    rng = random.Random(42)
    await start(dut)
    digits = (WIDTH - 3) // 2
    for trial in range(200):
        divisor = random_divisor(rng) if trial else DIVISOR_LIMIT - 1
        dividend = rng.randrange(divisor << (2 * digits))
        await load(dut, divisor)
        remainder = dividend >> (2 * digits)
        quotient = 0
        for index in reversed(range(digits)):
            digit, remainder = await step(dut, remainder, (dividend >> (2 * index)) & 3)
            quotient = (quotient << 2) | digit
        want = divmod(dividend, divisor)
        assert (quotient, remainder) == want, f"{dividend} / {divisor}: got {quotient}, {remainder}"
    dut._log.info("200 divisions of %d digits exact", digits)


@cocotb.test()
async def divisor_held(dut):
    """The multiples change only at a rising edge with load_i high."""
    await start(dut)
    await load(dut, 12345)
    for _ in range(5):
        dut.divisor_i.value = 999
        await FallingEdge(dut.clk_i)
    digit, rest = await step(dut, 12344, 3)
    assert unsigned(dut.divisor_o) == 12345, f"divisor_o changed to {unsigned(dut.divisor_o)}"
    assert (digit, rest) == divmod(4 * 12344 + 3, 12345), f"got {(digit, rest)}"
    dut._log.info("divisor held for 5 clocks without load_i")
