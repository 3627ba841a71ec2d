"""cocotb bench for hm_twiddle_mult against the four-product formula."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from arith_tb import extremes, operand, round_saturate
from common_tb import signed, start_clock

LATENCY = 4
DATA_WIDTH = int(os.environ.get("HM_DATAWIDTH", "12"))
COEF_WIDTH = int(os.environ.get("HM_COEFWIDTH", "14"))
SHIFT = int(os.environ.get("HM_SHIFT", "11"))


@cocotb.test()
async def twiddle_products(dut):
    """Rounded and saturated products equal those of four multipliers, one per clock."""
    rng = random.Random(17)
    await start_clock(dut)
    a_values = extremes(DATA_WIDTH)
    w_values = extremes(COEF_WIDTH)
    cases = [(a_re, a_im, w_re, w_im) for a_re in a_values[::2] for a_im in a_values[1::2]
             for w_re in w_values[::2] for w_im in w_values[1::2]]
    for _ in range(4000):
        cases.append((operand(rng, DATA_WIDTH, a_values), operand(rng, DATA_WIDTH, a_values),
                      operand(rng, COEF_WIDTH, w_values), operand(rng, COEF_WIDTH, w_values)))

    # Expect the rounded four-product form
    expected = []
    saturated = 0
    top = 1 << (DATA_WIDTH - 1)
    for a_re, a_im, w_re, w_im in cases:
        out = (round_saturate(a_re * w_re - a_im * w_im, SHIFT, DATA_WIDTH),
               round_saturate(a_im * w_re + a_re * w_im, SHIFT, DATA_WIDTH))
        saturated += abs(out[0]) >= top - 1 or abs(out[1]) >= top - 1
        expected.append(out)

    # Drive the coefficient and its two sums, and compare after the latency
    for cycle in range(len(cases) + LATENCY + 1):
        await FallingEdge(dut.clk_i)
        a_re, a_im, w_re, w_im = cases[cycle] if cycle < len(cases) else (0, 0, 0, 0)
        dut.a_re_i.value = a_re
        dut.a_im_i.value = a_im
        dut.w_re_i.value = w_re
        dut.w_sum_i.value = w_re + w_im
        dut.w_diff_i.value = w_im - w_re
        await ReadOnly()
        index = cycle - LATENCY
        if 0 <= index < len(cases):
            got = (signed(dut.p_re_o), signed(dut.p_im_o))
            want = expected[index]
            assert got == want, f"case {index} {cases[index]}: got {got}, expected {want}"
    assert saturated > 0, "no case reached the output limits"
    dut._log.info("checked %d twiddle products, %d at the limits", len(cases), saturated)
