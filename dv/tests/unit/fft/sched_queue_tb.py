"""cocotb tests of the burst queue of hm_fft_sched while the live credits are held off."""

from cocotb.triggers import FallingEdge

from sched_replay_tb import SourceBench
from sched_shift_tb import check_burst, slot, watched
from hm_struct import pack_slots

# Open bursts that the sequencer admits (Open bursts, interface document)
OPEN_BURSTS = 8
SYMBOLS = 2
FRAMES = SYMBOLS + 2
SPACING = 900


def queue_slot():
    return slot(7, 16, SYMBOLS, mask=0b0011)


async def admit_held(bench, burst_ids, first_start):
    """Admit one burst every 40 clocks with the live credits held."""
    starts = {}
    for index, burst_id in enumerate(burst_ids):
        starts[burst_id] = first_start + SPACING * index
        await bench.admit(burst_id, 0, starts[burst_id])
        await bench.clocks(40)
    return starts


async def cut_newest(bench, burst_id, admit_id=None, start=0):
    """Cut a burst before its first frame, with an admission in the same clock if asked."""
    bench.cut_fields = dict(replay=0, burst_id=burst_id, last_valid=0, none_valid=1)
    bench.cut_at = bench.cycle + 1
    if admit_id is None:
        await FallingEdge(bench.dut.clk_i)
        await FallingEdge(bench.dut.clk_i)
    else:
        await bench.admit(admit_id, 0, start)


async def release_and_check(bench, starts, cfg):
    """Return every held credit, then check each burst's frames and their admission order."""
    dut = bench.dut
    end = max(starts.values()) + 2 * 128 + FRAMES * 144 + 200
    await bench.wait_for(lambda: bench.now_time(bench.cycle) > end, 200_000, "the last burst's samples")
    held = len(bench.lives())
    dut._log.info("%d live frames before the release, %d credits held", held, len(bench.held))
    bench.hold_credits = False
    bench.release = len(bench.held)
    want = FRAMES * len(starts)
    await bench.wait_for(lambda: len(bench.lives()) >= want, 200_000, f"{want} live frames")
    await bench.clocks(2000)
    live = bench.lives()
    assert len(live) == want, f"{len(live)} live frames, expected {want}"
    order = [r["desc"]["burst_id"] for r in live]
    expected = [burst_id for burst_id in starts for _ in range(FRAMES)]
    assert order == expected, f"frames left in burst order {order}, expected {expected}"
    for burst_id, start in starts.items():
        check_burst(dut._log, live, burst_id, start, cfg, {})
    dut._log.info("%d bursts requested whole, one after another in admission order", len(starts))


@watched(600_000)
async def queue_held_bursts(dut):
    """Eight bursts admitted while the credits are held all wait, and each gets its frames once released."""
    cfg = queue_slot()
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.hold_credits = True
    burst_ids = list(range(20, 20 + OPEN_BURSTS))
    starts = await admit_held(bench, burst_ids, 1000)
    dut._log.info("admitted bursts %s with the live credits held", burst_ids)
    await release_and_check(bench, starts, cfg)


@watched(600_000)
async def queue_newest_cut(dut):
    """A cut before the first frame removes the newest waiting burst, so a full queue takes the next admission."""
    cfg = queue_slot()
    bench = SourceBench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([cfg, cfg, cfg, cfg])
    bench.hold_credits = True
    burst_ids = list(range(40, 40 + OPEN_BURSTS))
    starts = await admit_held(bench, burst_ids, 1000)
    dut._log.info("queue full with bursts %s", burst_ids)

    # Preempt the newest burst by the next one in the same clock
    next_start = starts[burst_ids[-1]] + SPACING
    await cut_newest(bench, burst_ids[-1], admit_id=48, start=next_start)
    del starts[burst_ids[-1]]
    starts[48] = next_start
    dut._log.info("burst %d cut before its first frame in the clock that admits burst 48", burst_ids[-1])

    # Cut the newest burst alone, then admit another into its place
    await bench.clocks(40)
    await cut_newest(bench, 48)
    del starts[48]
    await bench.clocks(40)
    await bench.admit(49, 0, next_start + SPACING)
    starts[49] = next_start + SPACING
    dut._log.info("burst 48 cut alone, burst 49 admitted after it")
    await release_and_check(bench, starts, cfg)
