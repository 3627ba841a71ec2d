"""cocotb bench for hm_vector_fit against a search for the least shift."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from arith_tb import extremes
from common_tb import signed, start_clock

LATENCY = 2
IN_WIDTH = int(os.environ.get("HM_IN_WIDTH", "46"))
OUT_WIDTH = int(os.environ.get("HM_OUT_WIDTH", "18"))


def fit(re, im):
    """Shift both parts right by the least amount that fits the output."""
    low = -(1 << (OUT_WIDTH - 1))
    high = (1 << (OUT_WIDTH - 1)) - 1
    shift = 0
    while not (low <= re >> shift <= high and low <= im >> shift <= high):
        shift += 1
    return re >> shift, im >> shift


@cocotb.test()
async def vector_fits(dut):
    """Extreme and random vectors of every size, one per clock."""
    rng = random.Random(19)
    await start_clock(dut)
    values = extremes(IN_WIDTH)
    cases = [(re, im) for re in values for im in values]
    for _ in range(3000):
        size = rng.randint(1, IN_WIDTH)
        cases.append((rng.randint(-(1 << (size - 1)), (1 << (size - 1)) - 1),
                      rng.randint(-(1 << (size - 1)), (1 << (size - 1)) - 1)))
    expected = [fit(re, im) for re, im in cases]

    for cycle in range(len(cases) + LATENCY + 1):
        await FallingEdge(dut.clk_i)
        re, im = cases[cycle] if cycle < len(cases) else (0, 0)
        dut.re_i.value = re
        dut.im_i.value = im
        await ReadOnly()
        index = cycle - LATENCY
        if 0 <= index < len(cases):
            got = (signed(dut.re_o), signed(dut.im_o))
            want = expected[index]
            assert got == want, f"case {index} {cases[index]}: got {got}, expected {want}"
    shifted = sum(expected[i] != cases[i] for i in range(len(cases)))
    dut._log.info("checked %d vectors, %d of them shifted", len(cases), shifted)
