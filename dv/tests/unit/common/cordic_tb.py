"""cocotb bench for hm_cordic against the bit-exact model and float64."""

import math
import os
import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, ReadOnly

import hm_common_model as model
from common_tb import check_flush, reset, signed, start_clock, unsigned

WIDTH = int(os.environ.get("HM_CORDIC_WIDTH", "18"))
STAGES = int(os.environ.get("HM_CORDIC_STAGES", "16"))
VECTORING = os.environ.get("HM_CORDIC_VECTORING", "1") == "1"
LATENCY = model.cordic_latency(STAGES)
TURN = 1 << 32


def full_circle_cases(rng):
    """Vectors or angles around the whole circle, edges included."""
    top = (1 << (WIDTH - 1)) - 1
    cases = []
    if VECTORING:
        for step in range(256):
            angle = 2 * math.pi * step / 256
            radius = top * rng.uniform(0.2, 1.0)
            cases.append((round(radius * math.cos(angle)), round(radius * math.sin(angle)), 0))
        low = -top - 1
        edges = [(top, 0), (low, 0), (0, top), (0, low), (low, low), (top, top), (low, top)]
        edges += [(low, 1), (low, -1), (1, 0), (-1, 0), (0, 1), (0, -1)]
        cases += [(x, y, 0) for x, y in edges]
    else:
        for step in range(256):
            angle = step * (TURN // 256) - TURN // 2
            cases.append((rng.randint(-top - 1, top), rng.randint(-top - 1, top), angle))
        for z in [-(1 << 31), (1 << 31) - 1, 1 << 30, (1 << 30) - 1, -(1 << 30), -(1 << 30) - 1, 0, -1, 1]:
            cases.append((top, -top - 1, z))
            cases.append((-top - 1, -top - 1, z))
    return cases


def random_cases(rng, count):
    top = (1 << (WIDTH - 1)) - 1
    cases = []
    for _ in range(count):
        scale = rng.randint(0, WIDTH - 2)
        x = rng.randint(-top - 1, top) >> scale
        y = rng.randint(-top - 1, top) >> scale
        z = rng.randint(-(1 << 31), (1 << 31) - 1)
        cases.append((x, y, z))
    return cases


def check_float(case, result):
    """Compare one result with float64 within the stated bounds."""
    x, y, z = case
    x_o, y_o, z_o = result
    gain = model.cordic_gain(STAGES)
    magnitude = math.hypot(x, y)
    if VECTORING:
        if magnitude == 0:
            return
        angle = math.atan2(y, x) / (2 * math.pi)
        error = ((z_o - z) / TURN - angle + 0.5) % 1.0 - 0.5
        bound = model.cordic_angle_bound(STAGES, magnitude)
        assert abs(error) <= bound, f"{case}: angle error {error:.3g} turn over {bound:.3g}"
        vector_error = math.hypot(x_o - gain * magnitude, y_o)
    else:
        theta = 2 * math.pi * z / TURN
        want_x = gain * (x * math.cos(theta) - y * math.sin(theta))
        want_y = gain * (x * math.sin(theta) + y * math.cos(theta))
        vector_error = math.hypot(x_o - want_x, y_o - want_y)
    bound = model.cordic_vector_bound(STAGES, magnitude)
    assert vector_error <= bound, f"{case}: vector error {vector_error:.3g} LSB over {bound:.3g}"


@cocotb.test()
async def stream_against_model(dut):
    """Full-circle and random inputs with gaps, bit-exact and within the float bounds."""
    rng = random.Random(21 if VECTORING else 22)
    await start_clock(dut)
    dut.in_valid_i.value = 0
    dut.in_user_i.value = 0
    await reset(dut)

    cases = full_circle_cases(rng) + random_cases(rng, 3000)
    xs, ys, zs = (np.array(column, dtype=np.int64) for column in zip(*cases))
    want = model.cordic(xs, ys, zs, WIDTH, STAGES, VECTORING)
    sent_cycle = []
    received = 0
    cycle = 0
    next_case = 0
    # The first input goes in the first cycle after the reset
    while received < len(cases):
        valid = next_case < len(cases) and (next_case == 0 or rng.random() < 0.85)
        if valid:
            x, y, z = cases[next_case]
            dut.x_i.value = x
            dut.y_i.value = y
            dut.z_i.value = z
            dut.in_user_i.value = next_case & 1
            sent_cycle.append(cycle)
            next_case += 1
        dut.in_valid_i.value = int(valid)
        await ReadOnly()
        if unsigned(dut.out_valid_o):
            index = received
            got = (signed(dut.x_o), signed(dut.y_o), signed(dut.z_o))
            expected = tuple(int(column[index]) for column in want)
            assert got == expected, f"case {index} {cases[index]}: got {got}, model {expected}"
            assert unsigned(dut.out_user_o) == index & 1, f"case {index}: user bit lost"
            assert cycle - sent_cycle[index] == LATENCY, f"case {index}: latency {cycle - sent_cycle[index]}"
            check_float(cases[index], got)
            received += 1
        cycle += 1
        assert cycle < 4 * len(cases) + 100, "outputs stopped"
        await FallingEdge(dut.clk_i)
    dut._log.info("%d results bit-exact and within bounds, latency %d", received, LATENCY)


@cocotb.test()
async def reset_flushes_pipeline(dut):
    """Inputs in flight at a reset never come out."""

    def drive(dut):
        dut.x_i.value = 1000
        dut.y_i.value = -1000
        dut.z_i.value = 0

    await check_flush(dut, LATENCY, drive)
