"""cocotb bench for hm_delay and hm_valid_delay."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import reset, start_clock, unsigned

DEPTH = int(os.environ.get("HM_DELAY_DEPTH", "3"))
WIDTH = int(os.environ.get("HM_DELAY_WIDTH", "8"))


@cocotb.test()
async def data_delay(dut):
    """Output equals the input Depth clocks earlier."""
    rng = random.Random(81)
    await start_clock(dut)
    history = []
    for cycle in range(500):
        await FallingEdge(dut.clk_i)
        value = rng.getrandbits(WIDTH)
        dut.d_i.value = value
        history.append(value)
        await ReadOnly()
        if cycle >= DEPTH:
            got = unsigned(dut.q_o)
            assert got == history[cycle - DEPTH], f"cycle {cycle}: got {got:#x}"
    dut._log.info("500 words delayed by %d", DEPTH)


@cocotb.test()
async def valid_delay_with_reset(dut):
    """Delayed valid bits, cleared by a reset in mid-flight."""
    rng = random.Random(82)
    await start_clock(dut)
    dut.d_i.value = 0
    await reset(dut)
    history = []
    resets = 0
    for cycle in range(2000):
        await FallingEdge(dut.clk_i)
        if cycle % 300 == 299:
            # Reset with bits in flight; the input right after it is set
            dut.rst_ni.value = 0
            dut.d_i.value = (1 << WIDTH) - 1
            await ReadOnly()
            assert unsigned(dut.q_o) == 0, f"cycle {cycle}: output not cleared by reset"
            await FallingEdge(dut.clk_i)
            dut.rst_ni.value = 1
            history = [0] * DEPTH
            resets += 1
        value = rng.getrandbits(WIDTH)
        dut.d_i.value = value
        history.append(value)
        await ReadOnly()
        if len(history) > DEPTH:
            want = history[-1 - DEPTH]
            got = unsigned(dut.q_o)
            assert got == want, f"cycle {cycle}: got {got:#x}, expected {want:#x}"
    dut._log.info("2000 cycles with %d resets", resets)
