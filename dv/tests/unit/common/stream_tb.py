"""cocotb bench for hm_fifo and hm_skid through their bench wrappers."""

import os
import random
from collections import deque

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common_tb import reset, start_clock, unsigned

PHASES = [(0.9, 0.9), (0.3, 0.95), (0.95, 0.2), (0.5, 0.5), (1.0, 1.0), (1.0, 0.0), (0.0, 1.0)]


def bench_depth():
    return int(os.environ.get("HM_STREAM_DEPTH", "0"))


def is_fifo():
    return bench_depth() > 0


def idle_inputs(dut):
    dut.in_valid_i.value = 0
    dut.in_data_i.value = 0
    dut.out_ready_i.value = 0


@cocotb.test()
async def ready_low_in_reset(dut):
    """in_ready_o and out_valid_o stay low while rst_ni is low."""
    await start_clock(dut)
    idle_inputs(dut)
    dut.in_valid_i.value = 1
    dut.rst_ni.value = 0
    for cycle in range(6):
        await FallingEdge(dut.clk_i)
        await ReadOnly()
        assert unsigned(dut.in_ready_o) == 0, f"in_ready_o high in reset, cycle {cycle}"
        assert unsigned(dut.out_valid_o) == 0, f"out_valid_o high in reset, cycle {cycle}"
    dut._log.info("in_ready_o and out_valid_o held low through reset")


@cocotb.test()
async def full_throughput(dut):
    """With valid and ready always high one word moves every clock."""
    await start_clock(dut)
    idle_inputs(dut)
    await reset(dut)
    sent = 0
    received = []
    cycles = 400
    for _ in range(cycles):
        await FallingEdge(dut.clk_i)
        dut.in_valid_i.value = 1
        dut.in_data_i.value = sent & 0xFFFF
        dut.out_ready_i.value = 1
        await ReadOnly()
        if unsigned(dut.in_ready_o):
            sent += 1
        if unsigned(dut.out_valid_o):
            received.append(unsigned(dut.out_data_o))
    assert received == list(range(len(received))), "words out of order"
    # A one-entry FIFO has no bypass, so it moves a word every other clock
    rate = 0.5 if bench_depth() == 1 else 1.0
    assert len(received) >= rate * cycles - 4, f"only {len(received)} words in {cycles} clocks"
    dut._log.info("moved %d words in %d clocks", len(received), cycles)


@cocotb.test()
async def random_traffic_with_resets(dut):
    """Random valid and ready, resets in mid-traffic, push right after each reset."""
    rng = random.Random(int(os.environ.get("HM_STREAM_SEED", "7")))
    depth = bench_depth()
    await start_clock(dut)
    idle_inputs(dut)
    await reset(dut)

    expected = deque()
    pending = None
    reset_left = 0
    reset_cycles = {1500, 3100, 3101 + 7, 5200, 7400}
    after_reset = []
    popped = set()
    max_count = 0
    transfers = 0
    total_cycles = 9000
    phase = PHASES[0]

    for cycle in range(total_cycles):
        await FallingEdge(dut.clk_i)
        if cycle % 600 == 0:
            phase = PHASES[(cycle // 600) % len(PHASES)]
            dut._log.info("cycle %d: valid %.2f, ready %.2f", cycle, *phase)

        # Enter or leave reset
        if cycle in reset_cycles:
            dut.rst_ni.value = 0
            reset_left = rng.randint(1, 4)
            lost = [word for word in after_reset if word in expected]
            after_reset = [word for word in after_reset if word not in lost]
            expected.clear()
            pending = None
            dut._log.info("cycle %d: reset for %d clocks", cycle, reset_left)
        elif reset_left > 0:
            reset_left -= 1
            if reset_left == 0:
                dut.rst_ni.value = 1
                pending = rng.getrandbits(16)
                after_reset.append(pending)

        # Drive the producer and the consumer
        if pending is None and rng.random() < phase[0]:
            pending = rng.getrandbits(16)
        dut.in_valid_i.value = int(pending is not None)
        dut.in_data_i.value = pending if pending is not None else rng.getrandbits(16)
        dut.out_ready_i.value = int(rng.random() < phase[1])

        # Observe what the next rising edge samples
        await ReadOnly()
        in_reset = reset_left > 0 or cycle in reset_cycles
        if in_reset:
            assert unsigned(dut.in_ready_o) == 0, f"cycle {cycle}: in_ready_o high in reset"
            assert unsigned(dut.out_valid_o) == 0, f"cycle {cycle}: out_valid_o high in reset"
            continue
        if depth:
            count = unsigned(dut.count_o)
            assert count == len(expected), f"cycle {cycle}: count {count}, expected {len(expected)}"
            assert unsigned(dut.out_valid_o) == (count > 0), f"cycle {cycle}: out_valid_o wrong"
            max_count = max(max_count, count)
        if unsigned(dut.out_valid_o) and unsigned(dut.out_ready_i):
            assert expected, f"cycle {cycle}: word out of an empty buffer"
            word = unsigned(dut.out_data_o)
            want = expected.popleft()
            assert word == want, f"cycle {cycle}: got {word:#x}, expected {want:#x}"
            popped.add(word)
            transfers += 1
        if pending is not None and unsigned(dut.in_ready_o):
            expected.append(pending)
            pending = None

    missing = [word for word in after_reset if word not in popped and word not in expected]
    assert not missing, f"words pushed right after reset never left: {missing}"
    if depth:
        assert max_count == depth, f"buffer never filled: max count {max_count} of {depth}"
    dut._log.info("%d transfers, %d resets, max count %d", transfers, len(after_reset), max_count)
