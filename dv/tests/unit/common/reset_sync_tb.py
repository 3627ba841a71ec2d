"""cocotb bench for hm_reset_sync in both modes."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

from common_tb import CLOCK_NS, start_clock, unsigned

SYNC_ASSERT = os.environ.get("HM_SYNC_ASSERT", "0") == "1"
STAGES = 2


async def edges_until(dut, level, limit=6):
    """Count rising edges until rst_no reaches level."""
    for count in range(1, limit + 1):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        if unsigned(dut.rst_no) == level:
            return count
    return None


async def between_edges(dut, rng):
    """Move to a random point strictly between two rising edges."""
    await RisingEdge(dut.clk_i)
    await Timer(rng.randint(1, CLOCK_NS - 1), unit="ns")


@cocotb.test()
async def assert_and_release(dut):
    """Assertion and release timing at random points within the clock period."""
    rng = random.Random(71)
    await start_clock(dut)
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    await ReadOnly()
    assert unsigned(dut.rst_no) == 0, "rst_no high while rst_ni held low"

    for trial in range(40):
        # Release
        await between_edges(dut, rng)
        dut.rst_ni.value = 1
        await ReadOnly()
        assert unsigned(dut.rst_no) == 0, f"trial {trial}: release passed straight through"
        count = await edges_until(dut, 1)
        assert count == STAGES, f"trial {trial}: release after {count} edges"
        for _ in range(rng.randint(0, 3)):
            await RisingEdge(dut.clk_i)

        # Assertion
        await between_edges(dut, rng)
        dut.rst_ni.value = 0
        await ReadOnly()
        if SYNC_ASSERT:
            assert unsigned(dut.rst_no) == 1, f"trial {trial}: assertion passed straight through"
            count = await edges_until(dut, 0)
            assert count == STAGES, f"trial {trial}: assertion after {count} edges"
        else:
            assert unsigned(dut.rst_no) == 0, f"trial {trial}: assertion not immediate"
        for _ in range(rng.randint(STAGES, 4)):
            await RisingEdge(dut.clk_i)
    mode = "synchronous" if SYNC_ASSERT else "asynchronous"
    dut._log.info("40 assertions (%s) and releases after %d edges", mode, STAGES)


@cocotb.test()
async def pulse_between_edges(dut):
    """A low pulse that misses every rising edge."""
    await start_clock(dut)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    for _ in range(4):
        await FallingEdge(dut.clk_i)
    await RisingEdge(dut.clk_i)
    await Timer(2, unit="ns")
    dut.rst_ni.value = 0
    await Timer(2, unit="ns")
    dut.rst_ni.value = 1
    await ReadOnly()
    low_now = unsigned(dut.rst_no) == 0
    seen_low = low_now
    for _ in range(4):
        await RisingEdge(dut.clk_i)
        await ReadOnly()
        seen_low = seen_low or unsigned(dut.rst_no) == 0
    if SYNC_ASSERT:
        assert not seen_low, "a pulse between edges reached rst_no"
        dut._log.info("pulse between edges ignored, as stated for synchronous assertion")
    else:
        assert low_now, "asynchronous assertion missed a short pulse"
        dut._log.info("short pulse reset the output at once")
