"""Top-level tests of block processing and replay."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
import tracking_tests as tracking
from hm_env import ExpectedBurst
from hm_model import airif, channel, replay, stimulus
from hm_model import float as reference
from hm_monitors import equalized_points
from hm_replay_env import PartialScoreboard, ReplayProbe, find_replay, hold_output, send_unmodelled

FULL = os.environ.get("HM_FULL") == "1"
SNR_DB = 30.0
LATENCY_MARGIN = 600

# Interrupt bits and LB_RESULT fields
IRQ_BURST_ABORT = 1 << 5
IRQ_FALLBACK = 1 << 8
CAUSE_REPLAY_TIMEOUT = 5
REPLAY_TIMEOUTS_ADDRESS = hm_regs.ADDRESS.get("CNT_REPLAY_TIMEOUTS", 0x130)


def env_int(name, default):
    return int(os.environ.get(name, default))


def block_config(fft_log2, cp_len, ant_mask, symbols, tag, **fields):
    fields.setdefault("modulation", airif.QAM16)
    fields.setdefault("block_mode", 1)
    return tracking.sized_config(fft_log2, cp_len, ant_mask=ant_mask, num_symbols=symbols, tag=tag, **fields)


def period_clocks(cfg):
    return (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"]


def burst_vectors(cfg):
    return 2 * airif.fft_size(cfg) + (2 + cfg["num_symbols"]) * (airif.fft_size(cfg) + cfg["cp_len"])


def last_useful_vector(cfg, start, symbol):
    n_fft = airif.fft_size(cfg)
    return start + 2 * n_fft + (symbol + 3) * (n_fft + cfg["cp_len"]) - 1


async def bench(dut, seed, ports=True, records=False, watchdog_cycles=200_000):
    """Testbench with the derotator monitor, the stream taps and, where hm_top has hm_replay, the replay probe."""
    tb = await tracking.bench(dut, seed, records=records, ports=ports, watchdog_cycles=watchdog_cycles)
    handle = find_replay(dut.u_top)
    tb.probe = ReplayProbe(dut, handle) if handle is not None else None
    if tb.probe is not None:
        cocotb.start_soon(tb.probe.run())
    tb.log.info("replay probe %s", "on " + handle._name if handle is not None else "off, hm_top has no hm_replay instance")
    return tb


async def configure(tb, cfg):
    status = await tracking.configure(tb, cfg)
    assert status == 0, f"tag 0x{cfg['tag']:02x} rejected with reason {status}"


def queue(tb, cfg, scenarios, lead, tail=600, gap=600, modelled=True):
    """Queue bursts of one configuration behind what was sent; returns the stream and the vector it starts at."""
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=gap, tail=tail, lead=lead)
    offset = tb.stream.vectors
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    tb.log.info("queue %d bursts of tag 0x%02x N=%d CP=%d mask 0x%x S=%d %s at vector %d", len(scenarios), cfg["tag"],
                airif.fft_size(cfg), cfg["cp_len"], cfg["ant_mask"], cfg["num_symbols"],
                "block" if cfg["block_mode"] else "successive", offset)
    if modelled:
        tb.send(stream.re, stream.im)
    else:
        send_unmodelled(tb, stream.re, stream.im)
        tb.stream.vectors += stream.length
    return stream, offset


async def wait_vector(tb, vector):
    """Wait until sample vector `vector` is complete at the antenna ports."""
    while len(tb.taps.vector_clock) <= vector:
        await ClockCycles(tb.dut.clk, 16)


async def configure_after(tb, cfg, stream, offset):
    """Commit `cfg` once the last burst of `stream` has sent its last useful sample, so it cannot apply earlier."""
    placed = stream.bursts[-1]
    await wait_vector(tb, offset + last_useful_vector(placed.burst.cfg, placed.start, placed.burst.cfg["num_symbols"] - 1))
    await configure(tb, cfg)


def scenario(cfg, tb, **fields):
    return channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB, **fields)


async def finish(tb, count, cycles, allow_missing=False):
    got = await tb.wait_records(count, cycles)
    await ClockCycles(tb.dut.clk, 200)
    tb.log.info("received %d of %d records, %d compared with the model, %d bit errors", got, count, tb.scoreboard.model_checked, tb.scoreboard.bit_errors)
    tb.assert_clean(allow_missing)
    return got


def burst_records(tb, burst_id):
    return [r for r in tb.decoder.records if r.header["burst_id"] == burst_id]


def check_flags(tb, burst_id, fallback):
    records = burst_records(tb, burst_id)
    assert records, f"burst {burst_id} sent no record"
    wrong = [r.header["symbol"] for r in records if r.header["fallback"] != fallback]
    assert not wrong, f"burst {burst_id}: fallback flag not {fallback} in the records of symbols {wrong[:8]}"


def model_trace(tb, burst_id):
    return next(t for t in tb.stream.run.bursts if t.admitted and t.burst_id == burst_id)


async def two_bursts_against_store(dut, over):
    """Block burst A stored, then a burst B of the same geometry that needs the free store exactly, or 128 samples more."""
    tb = await bench(dut, seed=501 + over)
    cfg_a = block_config(7, 16, 0x3, 30, 0x51)
    cfg_b = dict(cfg_a, num_symbols=30 + over, tag=0x52 + over)
    need_a, need_b = replay.burst_samples(cfg_a), replay.burst_samples(cfg_b)
    depth = replay.STORE_DEPTH[tb.num_antennas]
    tb.log.info("store %d samples: A needs %d, B needs %d, %d over the free store", depth, need_a, need_b, need_a + need_b - depth)
    await configure(tb, cfg_a)
    stream_a, offset_a = queue(tb, cfg_a, [scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=100)

    # The same geometry activates while A's replay is pending
    await configure_after(tb, cfg_b, stream_a, offset_a)
    queue(tb, cfg_b, [scenario(cfg_b, tb)], lead=100)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + cfg_b["num_symbols"]
    await finish(tb, count, 40 * period_clocks(cfg_a) * 2 + 40_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    assert model_trace(tb, 0).stored and model_trace(tb, 1).stored == (not over), "the model's fit differs from the test's plan"

    # Records, LB_RESULT and the interrupt say which burst fell back
    check_flags(tb, 0, 0)
    check_flags(tb, 1, over)
    result = await hm_regs.read(tb, "LB_RESULT")
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("LB_RESULT 0x%08x, FALLBACK %d, IRQ_STATUS 0x%03x", result, (result >> 19) & 1, status)
    assert (result >> 19) & 1 == over, f"LB_RESULT.FALLBACK {(result >> 19) & 1} for burst B"
    assert bool(status & IRQ_FALLBACK) == bool(over), f"IRQ_STATUS.FALLBACK {int(bool(status & IRQ_FALLBACK))}"
    if tb.probe is not None:
        tb.log.info("replay frames taken %d, replay_pending fell at %s", len(tb.probe.takes), tb.probe.pending_falls)
        frames = 2 * 2 + cfg_a["num_symbols"] + (0 if over else cfg_b["num_symbols"])
        assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
        tb.log.info("least free store %d samples", tb.probe.least_free)
        assert over or tb.probe.least_free == 0, f"the store never filled, least free {tb.probe.least_free}"


@cocotb.test()
async def store_exact_fill(dut):
    """A burst that needs exactly the free store is stored and replayed, every record bit-exact with fallback 0."""
    await two_bursts_against_store(dut, 0)


@cocotb.test()
async def store_one_over(dut):
    """A burst that needs more than the free store runs in successive mode with the fallback flag, records bit-exact."""
    await two_bursts_against_store(dut, 1)


@cocotb.test()
async def r4_full_store_then_geometry(dut):
    """Store exactly full at N = 512, two antennas, S = 14, then a commit to four-antenna 128-point successive traffic."""
    tb = await bench(dut, seed=504, watchdog_cycles=300_000)
    cfg_a = block_config(9, 32, 0x3, 14, 0x54)
    assert replay.burst_samples(cfg_a) == replay.STORE_DEPTH[tb.num_antennas], "A does not fill the store exactly"
    cfg_c = block_config(7, 8, 0xF, 6, 0x55, block_mode=0)
    tb.scoreboard = PartialScoreboard(tb.log, modelled=[0])
    await configure(tb, cfg_a)
    queue(tb, cfg_a, [scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)

    # Commit the other geometry as soon as A's samples are in
    await tb.drain_inputs()
    committed = tb.taps.clock
    await hm_regs.write_shadow(tb, cfg_c)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    waited = False
    applied = None
    for _ in range(40_000):
        status = await hm_regs.read(tb, "STATUS")
        waited |= bool(hm_regs.field(status, 1, 1))
        if not hm_regs.field(status, 0, 1):
            assert hm_regs.field(status, 2, 2) == hm_regs.RESULT_APPLIED, f"commit rejected with reason {hm_regs.field(status, 4, 5)}"
            applied = tb.taps.clock
            break
    assert applied is not None, "the commit was not applied within 120,000 clocks"
    tb.log.info("R4: commit at clock %d, applied at %d (%d clocks later), COMMIT_WAITING seen %d", committed, applied, applied - committed, waited)

    # Run the new geometry back to back once it is active
    queue(tb, cfg_c, [scenario(cfg_c, tb) for _ in range(2)], lead=300, gap=300, modelled=False)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + 2 * cfg_c["num_symbols"]
    await finish(tb, count, 200_000)
    assert tb.scoreboard.model_checked == cfg_a["num_symbols"], f"{tb.scoreboard.model_checked} of A's records compared with the model"
    check_flags(tb, 0, 0)
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors in the 128-point bursts"
    assert waited, "the commit never waited, although A's replay was pending"
    if tb.probe is not None:
        fall = tb.probe.pending_falls[0] if tb.probe.pending_falls else None
        tb.log.info("R4: replay_pending fell at clock %s, the set applied at %d", fall, applied)
        assert fall is not None and applied >= fall, "the set activated while the replay was pending"
    last_a = max(r.time_ns for r in burst_records(tb, 0)) / 10
    tb.log.info("R4: A's 14 records left by clock %d, every symbol once", int(last_a))


@cocotb.test()
async def r5_replay_backpressure(dut):
    """Replay at one antenna and N = 128, S = 100, under output hold-off: records in order, none lost, every LLR bit-exact."""
    pattern = os.environ.get("HM_BACKPRESSURE", "holdoff")
    tb = await bench(dut, seed=505, watchdog_cycles=300_000)
    cfg = block_config(7, 16, 0x1, env_int("HM_SYMBOLS", 100), 0x56, modulation=airif.QAM64)
    await configure(tb, cfg)
    tb.set_backpressure(pattern)
    queue(tb, cfg, [scenario(cfg, tb)], lead=tracking.lead_vectors(cfg))
    await tb.drain_inputs()
    count = cfg["num_symbols"]
    await finish(tb, count, 40 * count * period_clocks(cfg) + 100_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_flags(tb, 0, 0)
    order = [r.header["symbol"] for r in tb.decoder.records]
    assert order == sorted(order), "a record overtook another"
    tb.log.info("R5: %d records under %s backpressure, %d cut records, in order, %d LLRs differ", len(order), pattern, tb.decoder.cut, tb.scoreboard.llr_mismatches)


@cocotb.test()
async def s5_commit_under_block_traffic(dut):
    """Block traffic at N = 128, CP = 32, two antennas, R = 4, S = 20, 1,000 clocks apart, and a commit to N = 256."""
    bursts = env_int("HM_BURSTS", 8)
    tb = await bench(dut, seed=506, watchdog_cycles=300_000)
    tb.bit_exact = False
    cfg = block_config(7, 32, 0x3, 20, 0x57, modulation=airif.QPSK)
    cfg_new = block_config(8, 32, 0x3, 20, 0x58, modulation=airif.QPSK)
    gap = 1000 // cfg["sample_period"]
    await configure(tb, cfg)
    tb.scoreboard = PartialScoreboard(tb.log, modelled=[])
    tb.scoreboard.hard_decisions = False
    stream, offset = queue(tb, cfg, [scenario(cfg, tb) for _ in range(bursts)], lead=tracking.lead_vectors(cfg), gap=gap, tail=gap, modelled=False)

    # Commit while the third burst streams
    third = offset + stream.bursts[2].start + burst_vectors(cfg) // 2
    while len(tb.taps.vector_clock) <= third:
        await ClockCycles(dut.clk, 64)
    committed = tb.taps.clock
    await hm_regs.write_shadow(tb, cfg_new)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    applied = None
    limit = (bursts + 4) * (burst_vectors(cfg) + gap) * cfg["sample_period"]
    while tb.taps.clock < committed + limit:
        status = await hm_regs.read(tb, "STATUS")
        if not hm_regs.field(status, 0, 1):
            assert hm_regs.field(status, 2, 2) == hm_regs.RESULT_APPLIED, f"commit rejected with reason {hm_regs.field(status, 4, 5)}"
            applied = tb.taps.clock
            break
    await tb.drain_inputs()
    await ClockCycles(dut.clk, 20_000)

    # Bursts that started after the commit and before the activation must not be stored
    received = sorted({r.header["burst_id"] for r in tb.decoder.records})
    flags = {b: {r.header["fallback"] for r in burst_records(tb, b)} for b in received}
    starts = [tb.taps.vector_clock[offset + p.start] for p in stream.bursts if offset + p.start < len(tb.taps.vector_clock)]
    late = [b for b in received if b < len(starts) and starts[b] > committed + 8 and (applied is None or starts[b] < applied)]
    stored_late = [b for b in late if 0 in flags[b]]
    tb.log.info("S5: %d bursts received, fallback flags %s, bursts after the commit %s", len(received), flags, late)

    # Every symbol of every received burst once, and hard decisions right
    errors = 0
    for b in received:
        symbols = sorted(r.header["symbol"] for r in burst_records(tb, b) if not r.header["abort"])
        assert symbols == list(range(cfg["num_symbols"])), f"burst {b}: symbols {symbols}"
        for r in burst_records(tb, b):
            sent = stream.bursts[b].burst.bits[r.header["symbol"]].reshape(-1, 2)
            errors += int(np.count_nonzero((r.llr[:, :2] < 0).astype(np.int64) != sent))
    assert errors == 0, f"{errors} bit errors at {SNR_DB} dB"

    # Bound: the replays pending at the commit drain at one frame per symbol period, then the next gap opens
    period = period_clocks(cfg)
    duration = (burst_vectors(cfg) + gap) * cfg["sample_period"]
    finish_clock = committed
    for b in received:
        if starts[b] < committed and 0 in flags[b]:
            end = tb.taps.vector_clock[offset + last_useful_vector(cfg, stream.bursts[b].start, cfg["num_symbols"] - 1)]
            finish_clock = max(end, finish_clock) + (2 + cfg["num_symbols"]) * period
    bound = finish_clock - committed + duration + LATENCY_MARGIN
    delay = None if applied is None else applied - committed
    tb.log.info("S5: commit at clock %d, applied %s clocks later, bound %d clocks", committed, delay, bound)
    assert not stored_late, f"bursts {stored_late} were stored while the new geometry waited"
    assert applied is not None and delay <= bound, f"the new set applied after {delay} clocks, bound {bound}"
    assert tb.watchdog.failed is None, tb.watchdog.failed


@cocotb.test()
async def live_burst_during_replay(dut):
    """A successive burst arrives while a block burst replays: its latency holds and the replay completes."""
    tb = await bench(dut, seed=507, watchdog_cycles=300_000)
    cfg_a = block_config(8, 64, 0x3, 20, 0x59)
    cfg_b = dict(cfg_a, block_mode=0, tag=0x5A)
    await configure(tb, cfg_a)
    stream_a, offset_a = queue(tb, cfg_a, [scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=60)
    await configure_after(tb, cfg_b, stream_a, offset_a)
    stream_b, offset_b = queue(tb, cfg_b, [scenario(cfg_b, tb)], lead=100)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + cfg_b["num_symbols"]
    await finish(tb, count, 40 * count * period_clocks(cfg_a) + 40_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_flags(tb, 0, 0)
    check_flags(tb, 1, 0)

    # Latency of every data symbol of B from its last useful sample
    bound = 2 * period_clocks(cfg_b) + LATENCY_MARGIN
    start = offset_b + stream_b.bursts[0].start
    clocks = tb.taps.vector_clock
    latencies = [tb.taps.record_end[(1, d)] - clocks[last_useful_vector(cfg_b, start, d)] for d in range(cfg_b["num_symbols"])]
    overlap = None
    if tb.probe is not None:
        replay_end = tb.probe.takes[-1] if tb.probe.takes else 0
        overlap = replay_end - clocks[start]
    tb.log.info("live latency during replay: worst %d clocks over %d symbols, bound %d; last replay take %s clocks after B's start",
                max(latencies), len(latencies), bound, overlap)
    assert max(latencies) <= bound, f"symbol {int(np.argmax(latencies))} took {max(latencies)} clocks, bound {bound}"
    if overlap is not None:
        assert overlap > 0, "the replay ended before the live burst arrived"


@cocotb.test()
async def preempted_block_burst(dut):
    """A stored burst cut by the next burst is replayed up to its last valid symbol and closed by its abort record."""
    kept = 8
    tb = await bench(dut, seed=510)
    cfg = block_config(7, 16, 0x3, 20, 0x5D)
    await configure(tb, cfg)

    # Send A with only its first data symbols, so B cuts it at the last of them
    stream_a = stimulus.burst_stream([cfg], [scenario(cfg, tb)], tb.num_antennas, tb.rng, lead=tracking.lead_vectors(cfg), tail=40, num_symbols=kept)
    stream_b = stimulus.burst_stream([cfg], [scenario(cfg, tb)], tb.num_antennas, tb.rng, lead=0)
    tb.scoreboard.expect(ExpectedBurst(cfg, stream_a.bursts[0].burst))
    tb.scoreboard.expect(ExpectedBurst(cfg, stream_b.bursts[0].burst))
    tb.log.info("burst A with %d of %d data symbols, then burst B", kept, cfg["num_symbols"])
    tb.send([np.concatenate((a, b)) for a, b in zip(stream_a.re, stream_b.re)], [np.concatenate((a, b)) for a, b in zip(stream_a.im, stream_b.im)])
    await tb.drain_inputs()
    count = kept + 1 + cfg["num_symbols"]
    await finish(tb, count, 80 * period_clocks(cfg) + 40_000)
    trace = model_trace(tb, 0)
    assert trace.stored and trace.kept == kept, f"the model stored {trace.stored} and kept {trace.kept}"
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_flags(tb, 0, 0)
    check_flags(tb, 1, 0)

    # A's records stop at its last valid symbol and its abort record closes it
    records = burst_records(tb, 0)
    symbols = [r.header["symbol"] for r in records]
    assert symbols == list(range(kept)) + [kept - 1] and records[-1].header["abort"], f"burst A records {symbols}"
    dropped = await hm_regs.read(tb, "CNT_DROPPED_SYMBOLS")
    aborts = await hm_regs.read(tb, "CNT_ABORTS")
    tb.log.info("burst A: %d records and its abort record, CNT_ABORTS %d, CNT_DROPPED_SYMBOLS %d", kept, aborts, dropped)
    assert aborts == 1 and dropped == cfg["num_symbols"] - kept, f"CNT_ABORTS {aborts}, CNT_DROPPED_SYMBOLS {dropped}"
    if tb.probe is not None:
        frames = 2 + kept + 2 + cfg["num_symbols"]
        assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"


@cocotb.test()
async def replay_timeout(dut):
    """Output held during a replay: the replay aborts at REPLAY_TIMEOUT with cause 5, its counter and BURST_ABORT."""
    timeout = env_int("HM_REPLAY_TIMEOUT", 1500)
    tb = await bench(dut, seed=508, watchdog_cycles=400_000)
    tb.idle_allowed = False
    cfg = block_config(7, 16, 0x1, 20, 0x5B)
    tb.scoreboard = PartialScoreboard(tb.log, modelled=[0], skip_aborts=True)
    await hm_regs.write(tb, "REPLAY_TIMEOUT", timeout)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_BURST_ABORT)
    await configure(tb, cfg)
    stream, offset = queue(tb, cfg, [scenario(cfg, tb)], lead=tracking.lead_vectors(cfg), tail=20)

    # Hold the output from the burst's last useful sample on
    last = offset + last_useful_vector(cfg, stream.bursts[0].start, cfg["num_symbols"] - 1)
    while len(tb.taps.vector_clock) <= last:
        await ClockCycles(dut.clk, 4)
    hold_output(tb)
    tb.idle_allowed = True
    tb.log.info("output held from clock %d", tb.taps.clock)
    await ClockCycles(dut.clk, 4 * timeout + 20 * airif.fft_size(cfg) + 5000)
    irq = int(dut.irq.value)
    tb.set_backpressure("none")
    tb.idle_allowed = False
    await tb.drain_inputs()
    await ClockCycles(dut.clk, 20_000)
    tb.assert_clean(allow_missing=True)

    # The abort record follows the record of the last data frame taken
    records = burst_records(tb, 0)
    aborts = [r for r in records if r.header["abort"]]
    whole = [r.header["symbol"] for r in records if not r.header["abort"]]
    assert len(aborts) == 1, f"{len(aborts)} abort records"
    abort = aborts[0].header
    last_valid = abort["symbol"]
    tb.log.info("abort record: last valid %d, none valid %d, records of symbols %s", last_valid, abort["none_valid"], whole)
    assert records[-1].header["abort"], "a record left after the abort record"
    assert whole == list(range(last_valid + 1)), f"records {whole}, last valid {last_valid}"
    assert abort["fallback"] == 0 and abort["last"] == 1 and abort["tag"] == cfg["tag"], f"abort header {abort}"
    assert last_valid < cfg["num_symbols"] - 1, "the replay finished, so the timeout was not reached"
    assert tb.scoreboard.model_checked == last_valid + 1, f"{tb.scoreboard.model_checked} records compared with the model"

    # Cause, counters and interrupt
    result = await hm_regs.read(tb, "LB_RESULT")
    replay_timeouts = await hm_regs.read(tb, REPLAY_TIMEOUTS_ADDRESS)
    aborted = await hm_regs.read(tb, "CNT_ABORTS")
    dropped = await hm_regs.read(tb, "CNT_DROPPED_SYMBOLS")
    status = await hm_regs.read(tb, "IRQ_STATUS")
    cause = (result >> 16) & 7
    tb.log.info("LB_RESULT 0x%08x cause %d, CNT_REPLAY_TIMEOUTS %d, CNT_ABORTS %d, CNT_DROPPED_SYMBOLS %d, IRQ_STATUS 0x%03x, irq %d",
                result, cause, replay_timeouts, aborted, dropped, status, irq)
    assert cause == CAUSE_REPLAY_TIMEOUT, f"cause {cause}"
    assert replay_timeouts == 1 and aborted == 1, f"CNT_REPLAY_TIMEOUTS {replay_timeouts}, CNT_ABORTS {aborted}"
    assert dropped == cfg["num_symbols"] - (last_valid + 1), f"CNT_DROPPED_SYMBOLS {dropped}"
    assert status & IRQ_BURST_ABORT and irq, f"IRQ_STATUS 0x{status:x}, irq {irq}"

    # The abort comes in the clock after the timeout's count, counted from the last take's busy frame
    if tb.probe is not None:
        assert len(tb.probe.aborts) == 1, f"{len(tb.probe.aborts)} replay aborts"
        busy = airif.fft_size(cfg) * len(airif.antennas(cfg))
        takes = [c for c in tb.probe.takes if c < tb.probe.aborts[0]]
        expected = takes[-1] + busy + timeout + 1
        tb.log.info("replay timeout: last take at clock %d, abort at %d, expected %d", takes[-1], tb.probe.aborts[0], expected)
        assert tb.probe.aborts[0] == expected, f"abort at clock {tb.probe.aborts[0]}, expected {expected}"


@cocotb.test()
async def target3_block(dut):
    """Target 3 in block mode, N = 128, two antennas: EVM of the replayed records within 0.5 dB of the float64 model."""
    bursts = env_int("HM_BURSTS", 1)
    tb = await bench(dut, seed=509, ports=False, records=True, watchdog_cycles=400_000)
    tracking.require_loop(tb)
    cfg = tracking.tracking_config(7, ant_mask=0x3, block_mode=1, tag=0x5C)
    assert replay.burst_samples(cfg) <= replay.STORE_DEPTH[tb.num_antennas], "the set does not fit the store"
    await configure(tb, cfg)
    scenarios = [
        channel.Scenario(
            epsilon=stimulus.random_offset(cfg, tb.rng),
            snr_db=tracking.TARGET3_SNR_DB,
            multipath=True,
            drift=tracking.TARGET3_DRIFT,
            phase_noise_db=tracking.TARGET3_PHASE_NOISE_DB,
        )
        for _ in range(bursts)
    ]
    stream = await tracking.tracking_run(tb, cfg, scenarios)
    tracking.check_monitors(tb, [(b, cfg) for b in range(bursts)])

    # Float64 block processing: the live pass sets the final word, the replay derotates with it throughout
    rtl = equalized_points(tb.taps)
    totals = np.zeros(4)
    n_fft = airif.fft_size(cfg)
    for number, placed in enumerate(stream.bursts):
        live = tracking.float_receiver(tb, cfg, stream, number)
        word, first_time = tb.nco.words[(0, number, 0, 0)]
        final = live.symbols[-1].freq
        rx = [(np.asarray(stream.re[a], dtype=float) + 1j * np.asarray(stream.im[a], dtype=float)) / 2048.0 for a in airif.antennas(cfg)]
        start = first_time - 2 * n_fft - cfg["cp_len"] + 4
        result = reference.Receiver(cfg, landing=tracking.LANDING_SYMBOLS, spec=True, track=False).run(rx, start=start, epsilon=final)
        replay_word = tb.nco.words.get((1, number, 0, 0), (None,))[0]
        tb.log.info("burst %d: final offset %.5f (float), replay word %s (RTL, %.5f)", number, final, replay_word,
                    replay_word / 2**32 * n_fft if replay_word is not None else float("nan"))
        parts = np.zeros(4)
        for d, sym in enumerate(result.symbols):
            sent = placed.burst.points[d]
            parts += (*tracking.evm_parts(rtl[(number, d)], sent), *tracking.evm_parts(sym.points, sent))
        totals += parts
        tb.log.info("burst %d: RTL EVM %.2f dB, float %.2f dB", number, 10 * np.log10(parts[0] / parts[1]), 10 * np.log10(parts[2] / parts[3]))
    rtl_db = 10 * np.log10(totals[0] / totals[1])
    float_db = 10 * np.log10(totals[2] / totals[3])
    tb.log.info("target 3 in block mode at N=%d: RTL EVM %.2f dB, float64 model %.2f dB, difference %+.2f dB, bound %.1f dB",
                n_fft, rtl_db, float_db, rtl_db - float_db, tracking.TARGET3_BOUND_DB)
    for b in range(bursts):
        check_flags(tb, b, 0)
    assert abs(rtl_db - float_db) <= tracking.TARGET3_BOUND_DB, f"EVM {rtl_db:.2f} dB against the float model's {float_db:.2f} dB"
