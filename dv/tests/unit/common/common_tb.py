"""Clock, reset and value helpers shared by the common block benches."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer

CLOCK_NS = 10


async def start_clock(dut):
    """Start the bench clock on clk_i once rst_ni has gone low.

    The clock waits 1 ns so that no rising edge meets the random power-up
    state before the reset.
    """
    if hasattr(dut, "rst_ni"):
        dut.rst_ni.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())


async def reset(dut, cycles=3):
    """Hold rst_ni low for a few cycles, changing it at falling edges."""
    dut.rst_ni.value = 0
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1


def signed(handle):
    """Signed value of a vector port."""
    return handle.value.to_signed()


def unsigned(handle):
    """Unsigned value of a port of any width."""
    return int(handle.value)


async def check_flush(dut, latency, drive):
    """Reset a valid pipeline with inputs in flight; none of them may come out.

    drive(dut) sets the data inputs of one valid input. After the reset the
    bench offers one input in the first cycle and expects it after latency.
    """
    await start_clock(dut)
    dut.in_valid_i.value = 0
    dut.in_user_i.value = 0
    await reset(dut)
    for _ in range(max(latency // 2, 1)):
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 1
        drive(dut)
    await FallingEdge(dut.clk_i)
    dut.in_valid_i.value = 0
    dut.rst_ni.value = 0
    await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.in_valid_i.value = 1
    drive(dut)
    for cycle in range(latency + 4):
        await ReadOnly()
        valid = int(dut.out_valid_o.value)
        assert valid == (cycle == latency), f"out_valid_o {valid} {cycle} clocks after the reset"
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 0
    dut._log.info("inputs in flight dropped, first input after reset out after %d clocks", latency)
