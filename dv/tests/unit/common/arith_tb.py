"""cocotb bench for hm_mult and hm_cmult against Python integer arithmetic."""

import os
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import signed, start_clock

MULT_LATENCY = 2
CMULT_LATENCY = 4


def env_int(name, default=0):
    return int(os.environ.get(name, str(default)))


def extremes(width):
    top = (1 << (width - 1)) - 1
    return [-top - 1, -top, -1, 0, 1, top]


def operand(rng, width, values):
    """Mostly random, sometimes an extreme value."""
    if values and rng.random() < 0.3:
        return rng.choice(values)
    return rng.randint(-(1 << (width - 1)), (1 << (width - 1)) - 1)


def round_saturate(value, shift, width):
    """Round half up by shift bits and clamp, written out with floor division."""
    if shift:
        value = (2 * value + (1 << shift)) // (1 << (shift + 1))
    top = (1 << (width - 1)) - 1
    return max(-top - 1, min(top, value))


@cocotb.test()
async def real_products(dut):
    """Products of random and extreme operands, one per clock."""
    a_width = env_int("HM_A_WIDTH")
    b_width = env_int("HM_B_WIDTH")
    rng = random.Random(11)
    await start_clock(dut)
    pairs = [(a, b) for a in extremes(a_width) for b in extremes(b_width)]
    pairs += [(operand(rng, a_width, []), operand(rng, b_width, [])) for _ in range(3000)]
    sent = []
    checked = 0
    for cycle in range(len(pairs) + MULT_LATENCY + 1):
        await FallingEdge(dut.clk_i)
        a, b = pairs[cycle] if cycle < len(pairs) else (0, 0)
        dut.a_i.value = a
        dut.b_i.value = b
        sent.append(a * b)
        await ReadOnly()
        if cycle >= MULT_LATENCY and cycle - MULT_LATENCY < len(pairs):
            want = sent[cycle - MULT_LATENCY]
            got = signed(dut.p_o)
            assert got == want, f"pair {cycle - MULT_LATENCY}: got {got}, expected {want}"
            checked += 1
    dut._log.info("checked %d products at latency %d", checked, MULT_LATENCY)


@cocotb.test()
async def complex_products(dut):
    """Complex products with rounding and saturation, one per clock."""
    a_width = env_int("HM_A_WIDTH")
    b_width = env_int("HM_B_WIDTH")
    out_width = env_int("HM_OUT_WIDTH")
    shift = env_int("HM_SHIFT")
    conjugate = env_int("HM_CONJUGATE")
    rng = random.Random(13 + conjugate)
    await start_clock(dut)

    a_values = extremes(a_width)
    b_values = extremes(b_width)
    cases = []
    for a_re in a_values:
        for b_im in b_values:
            cases.append((a_re, a_values[0], b_values[0], b_im))
            cases.append((a_re, a_values[-1], b_values[-1], b_im))
    for _ in range(4000):
        cases.append(
            (
                operand(rng, a_width, a_values),
                operand(rng, a_width, a_values),
                operand(rng, b_width, b_values),
                operand(rng, b_width, b_values),
            )
        )

    expected = []
    saturated = 0
    for a_re, a_im, b_re, b_im in cases:
        b = complex(b_re, -b_im if conjugate else b_im)
        re = a_re * int(b.real) - a_im * int(b.imag)
        im = a_im * int(b.real) + a_re * int(b.imag)
        out = (round_saturate(re, shift, out_width), round_saturate(im, shift, out_width))
        top = 1 << (out_width - 1)
        if abs(out[0]) >= top - 1 or abs(out[1]) >= top - 1:
            saturated += 1
        expected.append(out)

    for cycle in range(len(cases) + CMULT_LATENCY + 1):
        await FallingEdge(dut.clk_i)
        a_re, a_im, b_re, b_im = cases[cycle] if cycle < len(cases) else (0, 0, 0, 0)
        dut.a_re_i.value = a_re
        dut.a_im_i.value = a_im
        dut.b_re_i.value = b_re
        dut.b_im_i.value = b_im
        await ReadOnly()
        index = cycle - CMULT_LATENCY
        if 0 <= index < len(cases):
            got = (signed(dut.p_re_o), signed(dut.p_im_o))
            want = expected[index]
            assert got == want, f"case {index} {cases[index]}: got {got}, expected {want}"
    assert saturated > 0, "no case reached the output limits"
    dut._log.info("checked %d complex products, %d at the limits", len(cases), saturated)
