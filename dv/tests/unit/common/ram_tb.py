"""cocotb bench for the RAM wrappers against a Python array."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import start_clock, unsigned

DEPTH = int(os.environ.get("HM_RAM_DEPTH", "64"))
WIDTH = int(os.environ.get("HM_RAM_WIDTH", "16"))


async def fill(dut, write, memory, rng):
    """Write every word once through the given write function."""
    for address in range(DEPTH):
        await FallingEdge(dut.clk_i)
        memory[address] = rng.getrandbits(WIDTH)
        write(address, memory[address])
    await FallingEdge(dut.clk_i)


@cocotb.test()
async def single_port(dut):
    """Random writes and reads; read data holds between reads."""
    rng = random.Random(61)
    await start_clock(dut)
    dut.en_i.value = 0
    dut.we_i.value = 0
    memory = [None] * DEPTH

    def write(address, data):
        dut.en_i.value = 1
        dut.we_i.value = 1
        dut.addr_i.value = address
        dut.wdata_i.value = data

    await fill(dut, write, memory, rng)
    last_read = None
    pending = None
    reads = 0
    for cycle in range(6000):
        dut.en_i.value = int(rng.random() < 0.8)
        dut.we_i.value = int(rng.random() < 0.4)
        dut.addr_i.value = rng.randrange(DEPTH)
        dut.wdata_i.value = rng.getrandbits(WIDTH)
        await ReadOnly()
        if pending is not None:
            last_read = pending
            pending = None
        if last_read is not None:
            got = unsigned(dut.rdata_o)
            assert got == last_read, f"cycle {cycle}: rdata_o {got:#x}, expected {last_read:#x}"
        if unsigned(dut.en_i):
            address = unsigned(dut.addr_i)
            if unsigned(dut.we_i):
                memory[address] = unsigned(dut.wdata_i)
            else:
                pending = memory[address]
                reads += 1
        await FallingEdge(dut.clk_i)
    dut._log.info("%d reads checked over %d words", reads, DEPTH)


@cocotb.test()
async def two_port(dut):
    """Random traffic on both ports; a read of the word being written returns the old word."""
    rng = random.Random(62)
    await start_clock(dut)
    dut.wen_i.value = 0
    dut.ren_i.value = 0
    memory = [None] * DEPTH

    def write(address, data):
        dut.wen_i.value = 1
        dut.waddr_i.value = address
        dut.wdata_i.value = data

    await fill(dut, write, memory, rng)
    last_read = None
    pending = None
    collisions = 0
    reads = 0
    for cycle in range(6000):
        write_address = rng.randrange(DEPTH)
        read_address = write_address if rng.random() < 0.2 else rng.randrange(DEPTH)
        dut.wen_i.value = int(rng.random() < 0.6)
        dut.waddr_i.value = write_address
        dut.wdata_i.value = rng.getrandbits(WIDTH)
        dut.ren_i.value = int(rng.random() < 0.7)
        dut.raddr_i.value = read_address
        await ReadOnly()
        if pending is not None:
            last_read = pending
            pending = None
        if last_read is not None:
            got = unsigned(dut.rdata_o)
            assert got == last_read, f"cycle {cycle}: rdata_o {got:#x}, expected {last_read:#x}"
        if unsigned(dut.ren_i):
            pending = memory[read_address]
            reads += 1
            collisions += unsigned(dut.wen_i) and read_address == write_address
        if unsigned(dut.wen_i):
            memory[write_address] = unsigned(dut.wdata_i)
        await FallingEdge(dut.clk_i)
    assert collisions > 100, "too few reads of the word being written"
    dut._log.info("%d reads checked, %d of them during a write of the same word", reads, collisions)
