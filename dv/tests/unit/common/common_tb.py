"""Clock, reset and sampling helpers shared by the common block benches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly

CLOCK_NS = 10


def start_clock(dut):
    """Start the 100 MHz bench clock on clk_i."""
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())


async def reset(dut, cycles=3):
    """Hold rst_ni low for a few cycles, changing it at falling edges."""
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


async def settle(dut):
    """Wait for the next falling edge and let the inputs driven there settle.

    Returns after ReadOnly, so callers drive first and then observe what
    the next rising edge will sample.
    """
    await FallingEdge(dut.clk_i)


def signed(handle):
    return handle.value.to_signed()


def unsigned(handle):
    return handle.value.to_unsigned()


async def observe():
    await ReadOnly()
