"""Directed tests of the per-burst drop sets of hm_ctrl_drops."""

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

from hm_struct import pack_slots

SYMBOLS = 4
FRAMES = SYMBOLS + 2


class DropBench:
    def __init__(self, dut):
        self.dut = dut

    async def start(self):
        dut = self.dut
        configs = [dict(fft_log2=7, cp_len=8, sample_period=4, ant_mask=mask, num_symbols=SYMBOLS, acq_window=8)
                   for mask in (0b1111, 0b0011, 0b1111, 0b1111)]
        dut.cfg_slots_i.value = pack_slots(configs)
        for name in ("rst_ni", "burst_active_i", "ant_dropped_i", "ant_late_i", "take_i", "release_i",
                     "burst_valid_i", "burst_id_i", "burst_slot_i", "cut_valid_i", "cut_burst_id_i",
                     "cut_last_valid_i", "cut_none_valid_i", "req_valid_i", "req_ready_i",
                     "req_burst_id_i", "burst_done_i", "done_burst_id_i"):
            getattr(dut, name).value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, 10, unit="ns").start())
        await ClockCycles(dut.clk_i, 3)
        await FallingEdge(dut.clk_i)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk_i)

    async def pulse(self, name, **fields):
        """One clock of a control input, with its fields, set between edges."""
        dut = self.dut
        for key, value in fields.items():
            getattr(dut, key).value = value
        getattr(dut, name).value = 1
        await FallingEdge(dut.clk_i)
        getattr(dut, name).value = 0

    async def take(self):
        """Candidate taken; hm_ingress clears its clip drops when burst_start_o comes back."""
        await self.pulse("take_i")
        assert int(self.dut.burst_start_o.value) == 1, "burst_start_o not one clock after the take"

    async def admit(self, burst_id, slot):
        # The sequencer's admit and the registered burst_valid are one clock apart
        await FallingEdge(self.dut.clk_i)
        await self.pulse("burst_valid_i", burst_id_i=burst_id, burst_slot_i=slot)

    async def cut_before_frames(self, burst_id, admit_id=None, slot=0):
        """Cut a burst before its first frame, with the next admission in the same clock if asked."""
        dut = self.dut
        await FallingEdge(dut.clk_i)
        dut.cut_burst_id_i.value = burst_id
        dut.cut_last_valid_i.value = 0
        dut.cut_none_valid_i.value = 1
        dut.cut_valid_i.value = 1
        if admit_id is not None:
            dut.burst_id_i.value = admit_id
            dut.burst_slot_i.value = slot
            dut.burst_valid_i.value = 1
        await FallingEdge(dut.clk_i)
        dut.cut_valid_i.value = 0
        dut.burst_valid_i.value = 0

    async def request(self, burst_id, count=1):
        dut = self.dut
        for _ in range(count):
            dut.req_burst_id_i.value = burst_id
            dut.req_valid_i.value = 1
            dut.req_ready_i.value = 1
            await FallingEdge(dut.clk_i)
            dut.req_valid_i.value = 0
            await FallingEdge(dut.clk_i)

    def flags(self, dropped=None, late=None):
        if dropped is not None:
            self.dut.ant_dropped_i.value = dropped
        if late is not None:
            self.dut.ant_late_i.value = late

    async def expect(self, frame, stream, label):
        await FallingEdge(self.dut.clk_i)
        got_frame = self.dut.frame_drop_o.value.to_unsigned()
        got_stream = self.dut.stream_drop_o.value.to_unsigned()
        self.dut._log.info("%s: frame_drop_o %s, stream_drop_o %s", label, f"{got_frame:04b}", f"{got_stream:04b}")
        assert got_frame == frame, f"{label}: frame_drop_o {got_frame:04b}, expected {frame:04b}"
        assert got_stream == stream, f"{label}: stream_drop_o {got_stream:04b}, expected {stream:04b}"


@cocotb.test()
async def drop_sets_follow_bursts(dut):
    """A late antenna reaches a burst whose successor is pending; clip drops stay with their own burst."""
    bench = DropBench(dut)
    await bench.start()
    dut.burst_active_i.value = 1

    # Burst 0 on four antennas, antenna 0 clip-dropped
    await bench.take()
    await bench.admit(0, 0)
    bench.flags(dropped=0b0001)
    await bench.expect(0b0001, 0b0001, "burst 0 with a clip drop")

    # A candidate is pending: the clip drop of burst 0 clears in hm_ingress but stays in its set
    await bench.take()
    bench.flags(dropped=0b0000)
    await bench.expect(0b0001, 0b0001, "candidate pending")

    # Antenna 3 becomes late while the candidate waits: burst 0 takes it at once
    bench.flags(dropped=0b1000, late=0b1000)
    await bench.expect(0b1001, 0b1001, "late while pending")

    # A clip drop of the pending candidate does not reach burst 0
    bench.flags(dropped=0b1010)
    await bench.expect(0b1001, 0b1001, "clip drop of the candidate")

    # The candidate fails: burst 0 takes the live flags again
    await bench.pulse("release_i")
    await bench.expect(0b1011, 0b1011, "candidate dropped again")

    # Another candidate is admitted as burst 1: it starts with late antennas and its own drops only
    await bench.take()
    bench.flags(dropped=0b1000)
    await bench.admit(1, 0)
    await bench.expect(0b1011, 0b1000, "burst 1 admitted behind burst 0")

    # Burst 0's frames leave, then burst 1's frames get its own set
    await bench.request(0, FRAMES)
    await bench.expect(0b1000, 0b1000, "burst 1 at the head")
    await bench.request(1, FRAMES)
    dut.burst_active_i.value = 0
    bench.flags(dropped=0, late=0)
    await ClockCycles(dut.clk_i, 4)


@cocotb.test()
async def covered_set_passed_whole(dut):
    """Two antennas: a clip drop before a candidate and a late antenna after it cover the mask, and the frames get the whole set."""
    bench = DropBench(dut)
    await bench.start()
    dut.burst_active_i.value = 1
    await bench.take()
    await bench.admit(5, 1)
    bench.flags(dropped=0b0001)
    await bench.expect(0b0001, 0b0001, "antenna 0 clip-dropped")
    await bench.take()
    bench.flags(dropped=0b0010, late=0b0010)
    await bench.expect(0b0011, 0b0011, "antenna 1 late, the set covers the mask")
    await bench.pulse("release_i")
    await bench.expect(0b0011, 0b0011, "candidate dropped, still covered")
    dut._log.info("the streamed set covers the mask for the antenna-loss cut, and the frames get it whole")
    await bench.request(5, FRAMES)
    dut.burst_active_i.value = 0
    bench.flags(dropped=0, late=0)
    await ClockCycles(dut.clk_i, 4)


# One drop set per open burst, each different
QUEUE_SETS = (0b0001, 0b0010, 0b0100, 0b1000, 0b0011, 0b0110, 0b1100, 0b1001, 0b0101)


async def admit_queue(bench, burst_ids):
    """Admit bursts back to back, each with its own clip drops, while no frame is requested."""
    for index, burst_id in enumerate(burst_ids):
        # hm_ingress clears the clip drops for the candidate one clock after the take
        await bench.take()
        await FallingEdge(bench.dut.clk_i)
        bench.flags(dropped=QUEUE_SETS[index])
        await bench.admit(burst_id, 0)
        await FallingEdge(bench.dut.clk_i)


@cocotb.test()
async def eight_bursts_wait(dut):
    """Eight bursts admitted with their frames held off each keep their own set until their frames leave."""
    bench = DropBench(dut)
    await bench.start()
    dut.burst_active_i.value = 1
    burst_ids = list(range(8))
    await admit_queue(bench, burst_ids)
    dut._log.info("eight bursts waiting, the newest still streaming")
    for index, burst_id in enumerate(burst_ids):
        await bench.expect(QUEUE_SETS[index], QUEUE_SETS[len(burst_ids) - 1], f"burst {burst_id} at the head")
        await bench.request(burst_id, FRAMES)
    dut.burst_active_i.value = 0
    bench.flags(dropped=0, late=0)
    await FallingEdge(dut.clk_i)
    await bench.expect(0, 0, "queue empty")
    for burst_id in burst_ids:
        await bench.pulse("burst_done_i", done_burst_id_i=burst_id)
    dut._log.info("every burst reached the head with its own set")


@cocotb.test()
async def full_queue_newest_cut(dut):
    """A cut before the first frame removes the newest burst, and a full queue takes the admission of that clock."""
    bench = DropBench(dut)
    await bench.start()
    dut.burst_active_i.value = 1
    burst_ids = list(range(10, 18))
    await admit_queue(bench, burst_ids)

    # Burst 18 preempts burst 17 before its first frame
    await bench.take()
    await FallingEdge(dut.clk_i)
    bench.flags(dropped=QUEUE_SETS[8])
    await bench.cut_before_frames(17, admit_id=18)
    dut._log.info("burst 17 cut before its first frame as burst 18 is admitted")
    await bench.pulse("burst_done_i", done_burst_id_i=17)

    # Burst 18 is cut alone, burst 19 then takes its place
    await bench.cut_before_frames(18)
    await bench.pulse("burst_done_i", done_burst_id_i=18)
    await bench.take()
    await FallingEdge(dut.clk_i)
    bench.flags(dropped=0b1110)
    await bench.admit(19, 0)
    await FallingEdge(dut.clk_i)
    sets = [(burst_id, QUEUE_SETS[index]) for index, burst_id in enumerate(burst_ids[:-1])] + [(19, 0b1110)]
    for burst_id, dropped in sets:
        await bench.expect(dropped, 0b1110, f"burst {burst_id} at the head")
        await bench.request(burst_id, FRAMES)
    dut.burst_active_i.value = 0
    bench.flags(dropped=0, late=0)
    await ClockCycles(dut.clk_i, 4)
    dut._log.info("bursts 10 to 16 and 19 left in order, the cut bursts left no entry")
