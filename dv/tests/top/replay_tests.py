"""Top-level tests of block processing and replay."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import hm_regs
import tracking_tests as tracking
from hm_env import CLOCK_NS, ExpectedBurst
from hm_model import airif, channel, nco, replay, stimulus
from hm_model import float as reference
from hm_monitors import equalized_points
from hm_replay_env import PartialScoreboard, ReplayProbe, find_replay, has_control_registers, hold_output, send_unmodelled

FULL = os.environ.get("HM_FULL") == "1"
SNR_DB = 30.0
LATENCY_MARGIN = 600

# Interrupt bits and LB_RESULT fields
IRQ_BURST_ABORT = 1 << 5
IRQ_FALLBACK = 1 << 8
IRQ_BURST_DONE = 1 << 9
CAUSE_REPLAY_TIMEOUT = 5
REPLAY_TIMEOUTS_ADDRESS = hm_regs.ADDRESS.get("CNT_REPLAY_TIMEOUTS", 0x130)

# Frame kinds of the descriptor
KIND_CES1 = 0
KIND_DATA = 2

COUNTERS = ("CNT_BURSTS", "CNT_MISSING_LOCKS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS", "CNT_OVERFLOWS", "CNT_REPLAY_TIMEOUTS")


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
    registers = has_control_registers(dut.u_top)
    tb.probe = ReplayProbe(dut, handle, tb if registers else None) if handle is not None else None
    if tb.probe is not None:
        cocotb.start_soon(tb.probe.run())
    tb.log.info("replay probe %s, free store and pending replay from %s", "on " + handle._name if handle is not None else "off, hm_top has no hm_replay instance",
                "REPLAY_STATUS" if registers else "the ports of hm_replay, as hm_top has no REPLAY_STATUS")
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


def stored_ids(tb):
    return [t.burst_id for t in tb.stream.run.bursts if t.admitted and t.stored] if tb.stream.run else []


def check_delivery(tb, cut_records=0):
    """Records of every burst in symbol order, each symbol once, an abort record only at the end."""
    by_burst = {}
    for record in tb.decoder.records:
        by_burst.setdefault(record.header["burst_id"], []).append(record)
    for burst_id, records in sorted(by_burst.items()):
        symbols = [r.header["symbol"] for r in records if not r.header["abort"]]
        aborts = [i for i, r in enumerate(records) if r.header["abort"]]
        assert symbols == list(range(len(symbols))), f"burst {burst_id}: records of symbols {symbols[:16]} left out of order, twice or with a gap"
        assert aborts in ([], [len(records) - 1]), f"burst {burst_id}: abort records at positions {aborts} of {len(records)}"
        if aborts:
            abort = records[-1].header
            last = -1 if abort["none_valid"] else abort["symbol"]
            assert len(symbols) == last + 1, f"burst {burst_id}: {len(symbols)} records, abort record names last valid {last}"
    assert tb.decoder.cut == cut_records, f"{tb.decoder.cut} records cut by a header before tlast, {cut_records} expected"
    assert tb.decoder.orphan_beats == 0, f"{tb.decoder.orphan_beats} LLR beats outside any record"
    tb.log.info("delivery: %d records of %d bursts, each in symbol order and once, %d cut", len(tb.decoder.records), len(by_burst), tb.decoder.cut)


def check_replay_order(tb, burst_ids):
    """Stored bursts replay oldest first, so the records of one never overtake those of an older one."""
    arrival = {}
    for index, record in enumerate(tb.decoder.records):
        first, _ = arrival.get(record.header["burst_id"], (index, index))
        arrival[record.header["burst_id"]] = (first, index)
    for older, newer in zip(burst_ids, burst_ids[1:]):
        if older in arrival and newer in arrival:
            assert arrival[older][1] < arrival[newer][0], f"a record of stored burst {newer} left before the last record of stored burst {older}"


async def check_counters(tb, **expected):
    """Read the counters of the Control section and compare the named ones."""
    values = {name: await hm_regs.read(tb, REPLAY_TIMEOUTS_ADDRESS if name == "CNT_REPLAY_TIMEOUTS" else name) for name in COUNTERS}
    tb.log.info("counters: %s", ", ".join(f"{name} {value}" for name, value in values.items()))
    wrong = {name: (values[name], want) for name, want in expected.items() if values[name] != want}
    assert not wrong, f"counters (read, expected): {wrong}"
    return values


async def check_last_burst(tb, symbols, cause, fallback):
    """LB_RESULT of the last admitted burst once its last record has left."""
    result = await hm_regs.read(tb, "LB_RESULT")
    seen = {"symbols": result & 0x3FF, "cause": (result >> 16) & 7, "fallback": (result >> 19) & 1, "done": (result >> 21) & 1}
    tb.log.info("LB_RESULT 0x%08x: %s", result, seen)
    want = {"symbols": symbols, "cause": cause, "fallback": fallback, "done": 1}
    assert seen == want, f"LB_RESULT fields {seen}, expected {want}"
    return result


def check_replay_words(tb, burst_id, last_frame):
    """Every replay frame m = 0 to L at its live first_time, derotated with desc.freq of live frame L, which is the model's word."""
    words = tb.nco.words
    expected = nco.signed_word(replay.final_word(model_trace(tb, burst_id).live, last_frame))
    live_last = words.get((0, burst_id, KIND_DATA, last_frame - 2))
    assert live_last is not None and live_last[0] == expected, f"burst {burst_id}: live frame L left hm_nco with {live_last}, model word {expected}"
    for m in range(last_frame + 1):
        key = (m, 0) if m < 2 else (KIND_DATA, m - 2)
        live = words.get((0, burst_id, *key))
        again = words.get((1, burst_id, *key))
        assert again is not None, f"burst {burst_id}: replay frame {m} never left hm_nco"
        assert again == (expected, live[1]), f"burst {burst_id}: replay frame {m} word and first_time {again}, live frame L word and live first_time {(expected, live[1])}"
    extra = [key for key in words if key[0] == 1 and key[1] == burst_id and (key[2] == KIND_DATA and key[3] > last_frame - 2)]
    assert not extra, f"burst {burst_id}: replay frames past L left hm_nco: {extra}"
    tb.log.info("burst %d: %d replay frames with the word %d of live frame L at their live positions", burst_id, last_frame + 1, expected)


async def two_bursts_against_store(dut, over):
    """Block burst A stored, then a burst B of the same geometry that needs the free store exactly, or one symbol more."""
    tb = await bench(dut, seed=501 + over)

    # Size A to half the store: S = 30 on two antennas in the large build, S = 14 on one in the small
    ant_mask = 0x3 if tb.num_antennas == 4 else 0x1
    symbols = replay.STORE_DEPTH[tb.num_antennas] // (2 * 128 * bin(ant_mask).count("1")) - replay.TRAINING_FRAMES
    cfg_a = block_config(7, 16, ant_mask, symbols, 0x51)
    cfg_b = dict(cfg_a, num_symbols=symbols + over, tag=0x52 + over)
    need_a, need_b = replay.burst_samples(cfg_a), replay.burst_samples(cfg_b)
    depth = replay.STORE_DEPTH[tb.num_antennas]
    tb.log.info("store %d samples: A needs %d, B needs %d, %d over the free store", depth, need_a, need_b, need_a + need_b - depth)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_FALLBACK)
    await configure(tb, cfg_a)
    stream_a, offset_a = queue(tb, cfg_a, [scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=100)

    # Activate the same geometry while A's replay is pending
    await configure_after(tb, cfg_b, stream_a, offset_a)
    queue(tb, cfg_b, [scenario(cfg_b, tb)], lead=100)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + cfg_b["num_symbols"]
    await finish(tb, count, 40 * period_clocks(cfg_a) * 2 + 40_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    assert model_trace(tb, 0).stored and model_trace(tb, 1).stored == (not over), "the model's fit differs from the test's plan"
    check_delivery(tb)
    check_replay_order(tb, stored_ids(tb))

    # Check the fallback flag in records, LB_RESULT and the interrupt
    check_flags(tb, 0, 0)
    check_flags(tb, 1, over)
    await check_last_burst(tb, cfg_b["num_symbols"], 0, over)
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("IRQ_STATUS 0x%03x, irq %d", status, int(dut.irq.value))
    assert bool(status & IRQ_FALLBACK) == bool(over), f"IRQ_STATUS.FALLBACK {int(bool(status & IRQ_FALLBACK))}"
    assert int(dut.irq.value) == over, f"irq {int(dut.irq.value)} with only FALLBACK enabled"
    await check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)

    # Check the replay frames and the store through hm_replay's ports
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    check_replay_words(tb, 0, cfg_a["num_symbols"] + 1)
    if not over:
        check_replay_words(tb, 1, cfg_b["num_symbols"] + 1)
    frames = 2 + cfg_a["num_symbols"] + (0 if over else 2 + cfg_b["num_symbols"])
    tb.log.info("replay frames taken %d of %d, least free store %d samples, replay_pending fell at %s", len(tb.probe.takes), frames, tb.probe.least_free, tb.probe.pending_falls)
    assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    if over:
        assert tb.probe.least_free == depth - need_a, f"least free store {tb.probe.least_free}, A alone leaves {depth - need_a}"
    else:
        assert tb.probe.least_free == 0, f"the store never filled, least free {tb.probe.least_free}"
    free, _ = await tb.probe.status()
    assert free == depth, f"the store is not empty after both bursts, {free} samples free"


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
    a_records = len(burst_records(tb, 0))
    tb.log.info("R4: commit at clock %d, applied at %d (%d clocks later), COMMIT_WAITING seen %d, %d of A's records out by then",
                committed, applied, applied - committed, waited, a_records)

    # Run the new geometry back to back once it is active
    stream_c, offset_c = queue(tb, cfg_c, [scenario(cfg_c, tb) for _ in range(2)], lead=300, gap=300, modelled=False)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + 2 * cfg_c["num_symbols"]
    await finish(tb, count, 200_000)
    assert tb.scoreboard.model_checked == cfg_a["num_symbols"], f"{tb.scoreboard.model_checked} of A's records compared with the model"
    check_delivery(tb)
    check_flags(tb, 0, 0)
    check_flags(tb, 1, 0)
    check_flags(tb, 2, 0)
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors in the 128-point bursts"
    assert waited, "the commit never waited, although A's replay was pending"
    await check_counters(tb, CNT_BURSTS=3, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)
    await check_last_burst(tb, cfg_c["num_symbols"], 0, 0)

    # Log the latency of the 128-point bursts, which the latency tests bound
    bound = 2 * period_clocks(cfg_c) + LATENCY_MARGIN
    clocks = tb.taps.vector_clock
    latencies = [tb.taps.record_end[(b + 1, d)] - clocks[last_useful_vector(cfg_c, offset_c + p.start, d)]
                 for b, p in enumerate(stream_c.bursts) for d in range(cfg_c["num_symbols"])]
    tb.log.info("R4: 128-point bursts after the activation, worst latency %d clocks, bound %d (logged only)", max(latencies), bound)

    # The set waits until every symbol of A was read from the store and the entry is released
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    frames = 2 + cfg_a["num_symbols"]
    fall = tb.probe.pending_falls[0] if tb.probe.pending_falls else None
    tb.log.info("R4: %d replay frames taken, the last at clock %s, replay_pending fell at %s, the set applied at %d",
                len(tb.probe.takes), tb.probe.takes[-1] if tb.probe.takes else None, fall, applied)
    assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    assert tb.probe.least_free == 0, f"the store never filled, least free {tb.probe.least_free}"
    assert not tb.probe.aborts, "A's replay timed out"
    assert fall is not None and tb.probe.takes[-1] < fall <= applied + tb.probe.resolution, "the set activated before A's last frame was read and the entry released"
    check_replay_words(tb, 0, frames - 1)


@cocotb.test()
async def r5_replay_backpressure(dut):
    """Replay at one antenna and N = 128, S = 100, under output hold-off: records in order, none lost, every LLR bit-exact."""
    pattern = os.environ.get("HM_BACKPRESSURE", "holdoff")
    tb = await bench(dut, seed=505, watchdog_cycles=300_000)
    cfg = block_config(7, 16, 0x1, env_int("HM_SYMBOLS", 100), 0x56, modulation=airif.QAM64)
    await configure(tb, cfg)
    tb.set_backpressure(pattern)
    held = {"clocks": 0, "longest": 0, "run": 0}

    async def count_hold_off():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.m_llr_tvalid.value) and not int(dut.m_llr_tready.value):
                held["clocks"] += 1
                held["run"] += 1
                held["longest"] = max(held["longest"], held["run"])
            else:
                held["run"] = 0

    cocotb.start_soon(count_hold_off())
    queue(tb, cfg, [scenario(cfg, tb)], lead=tracking.lead_vectors(cfg))
    await tb.drain_inputs()
    count = cfg["num_symbols"]
    await finish(tb, count, 40 * count * period_clocks(cfg) + 100_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_delivery(tb)
    check_flags(tb, 0, 0)
    first_clock = min(r.time_ns for r in tb.decoder.records) / CLOCK_NS
    last_clock = max(r.time_ns for r in tb.decoder.records) / CLOCK_NS
    tb.log.info("R5: %d records under %s backpressure in order, %d cut, %d LLRs differ; output held %d clocks with valid high, longest %d; records from clock %d to %d",
                count, pattern, tb.decoder.cut, tb.scoreboard.llr_mismatches, held["clocks"], held["longest"], first_clock, last_clock)
    await check_counters(tb, CNT_BURSTS=1, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)
    await check_last_burst(tb, count, 0, 0)
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    takes = tb.probe.takes
    tb.log.info("R5: %d replay frames taken from clock %s to %s, closest two %s clocks apart",
                len(takes), takes[0] if takes else None, takes[-1] if takes else None, min(np.diff(takes)) if len(takes) > 1 else None)
    assert len(takes) == count + 2, f"{len(takes)} replay frames taken, {count + 2} expected"
    assert not tb.probe.aborts, "the replay timed out"
    check_replay_words(tb, 0, count + 1)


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

    # Sort the received bursts by start against the commit and the activation
    received = sorted({r.header["burst_id"] for r in tb.decoder.records})
    flags = {b: {r.header["fallback"] for r in burst_records(tb, b)} for b in received}
    starts = [tb.taps.vector_clock[offset + p.start] for p in stream.bursts if offset + p.start < len(tb.taps.vector_clock)]
    before = [b for b in received if b < len(starts) and starts[b] < committed]
    late = [b for b in received if b < len(starts) and starts[b] > committed + 8 and (applied is None or starts[b] < applied)]
    stored_before = [b for b in before if flags[b] == {0}]
    stored_late = [b for b in late if 0 in flags[b]]
    tb.log.info("S5: %d bursts received, fallback flags %s, stored before the commit %s, started after it %s", len(received), flags, stored_before, late)

    # Check every symbol of every received burst once, and the hard decisions
    check_delivery(tb)
    errors = 0
    for b in received:
        symbols = sorted(r.header["symbol"] for r in burst_records(tb, b) if not r.header["abort"])
        assert symbols == list(range(cfg["num_symbols"])), f"burst {b}: symbols {symbols}"
        assert len(flags[b]) == 1, f"burst {b}: fallback flag differs between its records"
        for r in burst_records(tb, b):
            sent = stream.bursts[b].burst.bits[r.header["symbol"]].reshape(-1, 2)
            errors += int(np.count_nonzero((r.llr[:, :2] < 0).astype(np.int64) != sent))
    assert errors == 0, f"{errors} bit errors at {SNR_DB} dB"
    await check_counters(tb, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)

    # Bound the activation by the Control section: each stored replay ends (2 + S + 3m)(N + CP)R after its live pass
    # or the one before, where m counts the live bursts admitted meanwhile, then one burst and its gap. A burst is
    # admitted after its training block and within about a period of it, so m counts every burst whose training
    # block ends between one period before the replay's start and its end.
    period = period_clocks(cfg)
    duration = (burst_vectors(cfg) + gap) * cfg["sample_period"]
    training_ends = [tb.taps.vector_clock[offset + p.start + 2 * airif.fft_size(cfg)] for p in stream.bursts
                     if offset + p.start + 2 * airif.fft_size(cfg) < len(tb.taps.vector_clock)]
    finish_clock = 0
    for b in before:
        if flags[b] == {0}:
            end = tb.taps.vector_clock[offset + last_useful_vector(cfg, stream.bursts[b].start, cfg["num_symbols"] - 1)]
            begin = max(end, finish_clock)
            admitted = 0
            while True:
                finish_clock = begin + (2 + cfg["num_symbols"] + 3 * admitted) * period
                count = sum(1 for t in training_ends if begin - period < t <= finish_clock)
                if count <= admitted:
                    break
                admitted = count
            tb.log.info("S5: burst %d replay from clock %d ends by %d with %d live bursts admitted meanwhile",
                        b, begin, finish_clock, admitted)
    bound = max(finish_clock, committed) - committed + duration
    delay = None if applied is None else applied - committed
    tb.log.info("S5: commit at clock %d, applied %s clocks later, bound %d clocks (replays pending at the commit end by %d)",
                committed, delay, bound, finish_clock - committed)
    assert stored_before, "no burst was stored before the commit, so the drain was not exercised"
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
    check_delivery(tb)
    check_flags(tb, 0, 0)
    check_flags(tb, 1, 0)
    await check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)

    # Latency of every data symbol of B from its last useful sample
    bound = 2 * period_clocks(cfg_b) + LATENCY_MARGIN
    start = offset_b + stream_b.bursts[0].start
    clocks = tb.taps.vector_clock
    latencies = [tb.taps.record_end[(1, d)] - clocks[last_useful_vector(cfg_b, start, d)] for d in range(cfg_b["num_symbols"])]
    a_after = [d for d in range(cfg_a["num_symbols"]) if tb.taps.record_end[(0, d)] > clocks[start]]
    order = [r.header["burst_id"] for r in tb.decoder.records]
    switches = sum(1 for x, y in zip(order, order[1:]) if x != y)
    tb.log.info("live latency during replay: worst %d clocks over %d symbols, bound %d; %d of A's records left after B's start, the output switched burst %d times",
                max(latencies), len(latencies), bound, len(a_after), switches)
    assert max(latencies) <= bound, f"symbol {int(np.argmax(latencies))} took {max(latencies)} clocks, bound {bound}"

    # The replay must still run when B's first sample arrives
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    during = [c for c in tb.probe.takes if c > clocks[start]]
    tb.log.info("replay frames taken after B's start: %d of %d", len(during), len(tb.probe.takes))
    assert len(tb.probe.takes) == 2 + cfg_a["num_symbols"], f"{len(tb.probe.takes)} replay frames taken"
    assert during, "the replay ended before the live burst arrived"
    check_replay_words(tb, 0, cfg_a["num_symbols"] + 1)


# Geometry of the stored burst A, the live burst B's data symbols and the seed of each case
LIVE_AHEAD_CASES = {
    "n128": (dict(fft_log2=7, cp_len=8, ant_mask=0xF, symbols=30, sample_period=8), 12, 521),
    "n2048": (dict(fft_log2=11, cp_len=128, ant_mask=0x3, symbols=2, sample_period=4), 4, 522),
}


@cocotb.test()
async def live_ahead_of_replay(dut):
    """A live burst arrives while a stored burst that fills the store replays: live latency, replay progress, bit-exact records."""
    case = os.environ.get("HM_LIVE_CASE", "n128")
    geometry, live_symbols, seed = LIVE_AHEAD_CASES[case]
    tb = await bench(dut, seed=seed, watchdog_cycles=400_000)
    cfg_a = block_config(geometry["fft_log2"], geometry["cp_len"], geometry["ant_mask"], geometry["symbols"], 0x5B,
                         sample_period=geometry["sample_period"])
    cfg_b = dict(cfg_a, block_mode=0, num_symbols=live_symbols, tag=0x5C)
    assert replay.burst_samples(cfg_a) == replay.STORE_DEPTH[tb.num_antennas], "A does not fill the store exactly"
    period = period_clocks(cfg_a)
    tb.log.info("%s: N=%d CP=%d mask 0x%x R=%d, A stores %d symbols, B has %d, T=%d clocks, replay frame %d clocks",
                case, airif.fft_size(cfg_a), cfg_a["cp_len"], cfg_a["ant_mask"], cfg_a["sample_period"], cfg_a["num_symbols"],
                live_symbols, period, airif.fft_size(cfg_a) * len(airif.antennas(cfg_a)))
    tb.set_pacing(cfg_a["sample_period"])

    # Send A, switch to successive mode once A's samples are in and send B right behind it
    await configure(tb, cfg_a)
    stream_a, offset_a = queue(tb, cfg_a, [scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)
    await configure_after(tb, cfg_b, stream_a, offset_a)
    stream_b, offset_b = queue(tb, cfg_b, [scenario(cfg_b, tb)], lead=60)
    await tb.drain_inputs()
    count = cfg_a["num_symbols"] + live_symbols
    await finish(tb, count, 20 * count * period + 80_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_delivery(tb)
    check_flags(tb, 0, 0)
    check_flags(tb, 1, 0)
    await check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)

    # Latency of every live symbol of B from its last useful sample
    bound = 2 * period + LATENCY_MARGIN
    start = offset_b + stream_b.bursts[0].start
    clocks = tb.taps.vector_clock
    latencies = [tb.taps.record_end[(1, d)] - clocks[last_useful_vector(cfg_b, start, d)] for d in range(live_symbols)]
    tb.log.info("%s: live latencies %s, bound %d", case, latencies, bound)

    # The replay must still run when B arrives and must finish
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    frames = 2 + cfg_a["num_symbols"]
    b_first = clocks[start]
    b_ces1 = clocks[start + 2 * airif.fft_size(cfg_b) - 1]
    during = [c for c in tb.probe.takes if c > b_first]
    beside = [c for c in tb.probe.takes if c > b_ces1]
    tb.log.info("%s: %d replay frames taken, %d after B's first sample, %d after B's last training sample, the last at clock %s",
                case, len(tb.probe.takes), len(during), len(beside), tb.probe.takes[-1] if tb.probe.takes else None)
    assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    assert during, "the replay ended before the live burst arrived"
    assert not tb.probe.aborts, "A's replay timed out"
    assert max(latencies) <= bound, f"live symbol {int(np.argmax(latencies))} took {max(latencies)} clocks, bound {bound}"
    check_replay_words(tb, 0, frames - 1)


@cocotb.test()
async def preempted_block_burst(dut):
    """A stored burst B cut by burst C during A's replay: A is untouched, B replays to its last valid symbol and closes with its abort record."""
    kept = 4
    tb = await bench(dut, seed=510, watchdog_cycles=300_000)
    cfg = block_config(7, 16, 0x1, 40, 0x5D)
    assert 3 * replay.burst_samples(cfg) <= replay.STORE_DEPTH[tb.num_antennas], "three bursts do not fit the store"
    await configure(tb, cfg)
    tb.set_backpressure("random")

    # Send A whole, then B with only its first data symbols, so C cuts B at the last of them
    stream_a = stimulus.burst_stream([cfg], [scenario(cfg, tb)], tb.num_antennas, tb.rng, lead=tracking.lead_vectors(cfg), tail=40)
    stream_b = stimulus.burst_stream([cfg], [scenario(cfg, tb)], tb.num_antennas, tb.rng, lead=0, tail=0, num_symbols=kept)
    stream_c = stimulus.burst_stream([cfg], [scenario(cfg, tb)], tb.num_antennas, tb.rng, lead=0)
    streams = (stream_a, stream_b, stream_c)
    for part in streams:
        tb.scoreboard.expect(ExpectedBurst(cfg, part.bursts[0].burst))
    tb.log.info("burst A, burst B with %d of %d data symbols, then burst C", kept, cfg["num_symbols"])
    tb.send([np.concatenate(parts) for parts in zip(*(part.re for part in streams))], [np.concatenate(parts) for parts in zip(*(part.im for part in streams))])
    await tb.drain_inputs()
    count = cfg["num_symbols"] + kept + 1 + cfg["num_symbols"]
    await finish(tb, count, 80 * cfg["num_symbols"] * period_clocks(cfg) + 40_000)
    assert [model_trace(tb, b).stored for b in range(3)] == [True] * 3, "the model did not store all three bursts"
    assert model_trace(tb, 0).kept is None and model_trace(tb, 1).kept == kept, f"the model kept {model_trace(tb, 1).kept} symbols of B"
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_delivery(tb)
    check_replay_order(tb, [0, 1, 2])
    for b in range(3):
        check_flags(tb, b, 0)

    # B's records stop at its last valid symbol and its abort record closes it
    records = burst_records(tb, 1)
    symbols = [r.header["symbol"] for r in records]
    assert symbols == list(range(kept)) + [kept - 1] and records[-1].header["abort"], f"burst B records {symbols}"
    assert records[-1].header["none_valid"] == 0 and records[-1].header["last"] == 1, f"abort header {records[-1].header}"
    assert not any(r.header["abort"] for r in burst_records(tb, 0)), "the replaying burst A was cut"
    await check_counters(tb, CNT_BURSTS=3, CNT_MISSING_LOCKS=0, CNT_ABORTS=1, CNT_DROPPED_SYMBOLS=cfg["num_symbols"] - kept, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)
    await check_last_burst(tb, cfg["num_symbols"], 0, 0)

    # The cut must land while A's replay is under way, and B's replay stops at L = last valid + 2
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    a_frames, b_frames = 2 + cfg["num_symbols"], 2 + kept
    frames = a_frames + b_frames + 2 + cfg["num_symbols"]
    tb.log.info("replay frames taken %d of %d, cuts at clocks %s, A's replay from clock %s to %s",
                len(tb.probe.takes), frames, tb.probe.cuts, tb.probe.takes[0] if tb.probe.takes else None,
                tb.probe.takes[a_frames - 1] if len(tb.probe.takes) >= a_frames else None)
    assert len(tb.probe.takes) == frames, f"{len(tb.probe.takes)} replay frames taken, {frames} expected"
    assert len(tb.probe.cuts) == 1 and tb.probe.cuts[0] < tb.probe.takes[a_frames - 1], "B was not cut while A's replay was under way"
    check_replay_words(tb, 0, a_frames - 1)
    check_replay_words(tb, 1, b_frames - 1)
    check_replay_words(tb, 2, a_frames - 1)


@cocotb.test()
async def replay_timeout(dut):
    """Output held during a replay: the replay aborts at REPLAY_TIMEOUT with cause 5, its counter and BURST_ABORT."""
    timeout = env_int("HM_REPLAY_TIMEOUT", 1500)
    tb = await bench(dut, seed=508, watchdog_cycles=400_000)
    tb.idle_allowed = False
    cfg = block_config(7, 16, 0x1, 20, 0x5B)
    tb.scoreboard = PartialScoreboard(tb.log, modelled=[0], skip_aborts=True)
    await hm_regs.write(tb, "REPLAY_TIMEOUT", timeout)
    assert await hm_regs.read(tb, "REPLAY_TIMEOUT") == timeout, "REPLAY_TIMEOUT does not read back"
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
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.set_backpressure("none")
    tb.idle_allowed = False
    await tb.drain_inputs()
    await ClockCycles(dut.clk, 20_000)
    tb.assert_clean(allow_missing=True)
    check_delivery(tb)

    # The abort record follows the record of the last data frame taken
    records = burst_records(tb, 0)
    aborts = [r for r in records if r.header["abort"]]
    whole = [r.header["symbol"] for r in records if not r.header["abort"]]
    assert len(aborts) == 1, f"{len(aborts)} abort records"
    abort = aborts[0].header
    last_valid = -1 if abort["none_valid"] else abort["symbol"]
    tb.log.info("abort record: last valid %d, none valid %d, records of symbols %s", last_valid, abort["none_valid"], whole)
    assert records[-1].header["abort"], "a record left after the abort record"
    assert whole == list(range(last_valid + 1)), f"records {whole}, last valid {last_valid}"
    assert abort["fallback"] == 0 and abort["last"] == 1 and abort["tag"] == cfg["tag"], f"abort header {abort}"
    assert abort["first"] == abort["none_valid"] and (abort["none_valid"] or abort["symbol"] == last_valid), f"abort header {abort}"
    assert last_valid < cfg["num_symbols"] - 1, "the replay finished, so the timeout was not reached"
    assert tb.scoreboard.model_checked == last_valid + 1, f"{tb.scoreboard.model_checked} records compared with the model"

    # Check cause, counters and interrupt
    dropped = cfg["num_symbols"] - (last_valid + 1)
    await check_counters(tb, CNT_BURSTS=1, CNT_MISSING_LOCKS=0, CNT_ABORTS=1, CNT_DROPPED_SYMBOLS=dropped, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=1)
    await check_last_burst(tb, last_valid + 1, CAUSE_REPLAY_TIMEOUT, 0)
    tb.log.info("IRQ_STATUS 0x%03x and irq %d while the output was held", status, irq)
    assert status & IRQ_BURST_ABORT and irq, f"IRQ_STATUS 0x{status:x}, irq {irq}"

    # The abort comes in the clock after the T-th idle clock, counted from the end of the last take's frame
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    assert len(tb.probe.aborts) == 1, f"{len(tb.probe.aborts)} replay aborts"
    busy = airif.fft_size(cfg) * len(airif.antennas(cfg))
    takes = [c for c in tb.probe.takes if c < tb.probe.aborts[0]]
    assert len(takes) == 3 + last_valid, f"{len(takes)} replay frames taken before the abort, last valid {last_valid}"
    assert len(tb.probe.takes) == len(takes), "a replay frame was taken after the abort"
    expected = takes[-1] + busy + timeout + 1
    tb.log.info("replay timeout: last take at clock %d, abort at %d, expected %d", takes[-1], tb.probe.aborts[0], expected)
    assert tb.probe.aborts[0] == expected, f"abort at clock {tb.probe.aborts[0]}, expected {expected}"


@cocotb.test()
async def rst_n_during_replay(dut):
    """rst_n inside a replayed record: no abort record, the store is empty after release and takes a burst that fills it."""
    tb = await bench(dut, seed=511, watchdog_cycles=300_000)
    cfg = block_config(7, 16, 0x3, 30, 0x5E)
    await configure(tb, cfg)
    queue(tb, cfg, [scenario(cfg, tb)], lead=tracking.lead_vectors(cfg))

    # Wait for a few replayed records, then for a beat inside the next record
    limit = tb.stream.vectors * cfg["sample_period"] + 40 * period_clocks(cfg)
    waited = 0
    while len(tb.decoder.records) < 4 and waited < limit:
        await ClockCycles(dut.clk, 16)
        waited += 16
    inside = False
    for _ in range(4 * period_clocks(cfg)):
        await RisingEdge(dut.clk)
        if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value) and not int(dut.m_llr_tuser.value) and not int(dut.m_llr_tlast.value):
            inside = True
            break
    before = len(tb.decoder.records)
    pending = (await tb.probe.status())[1] if tb.probe is not None else None
    tb.log.info("rst_n after %d records of burst 0, inside a record %s, replay_pending %s", before, inside, pending)
    if tb.probe is not None:
        await tb.probe.pause()
    assert before >= 4 and inside, "no replayed record was leaving, so rst_n did not fall inside a replay"

    # Pulse rst_n alone and drop the samples the sources still hold
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for src in tb.sources:
        src.clear()
    await ClockCycles(dut.clk, 8)
    assert not int(dut.m_llr_tvalid.value), "m_llr_tvalid high during rst_n"
    tb.scoreboard = type(tb.scoreboard)(tb.log)
    tb.reset_model(hm_regs.default_config(0))
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE)
    await ClockCycles(dut.clk, 8)
    if tb.probe is not None:
        tb.probe.resume()
        free, pending = await tb.probe.status()
        offer = int(tb.probe.replay.offer_valid_o.value)
        tb.log.info("after release: store_free %d, replay_pending %d, offer_valid %d", free, pending, offer)
        assert (free, pending, offer) == (replay.STORE_DEPTH[tb.num_antennas], 0, 0), "hm_replay kept an entry through rst_n"

    # A burst that needs the whole store must be stored after the reset
    cfg_full = block_config(9, 32, 0x3, 14, 0x5F)
    assert replay.burst_samples(cfg_full) == replay.STORE_DEPTH[tb.num_antennas]
    await configure(tb, cfg_full)
    queue(tb, cfg_full, [scenario(cfg_full, tb)], lead=tracking.lead_vectors(cfg_full))
    await tb.drain_inputs()
    count = cfg_full["num_symbols"]
    await tb.wait_records(before + count, 40 * count * period_clocks(cfg_full) + 40_000)
    await ClockCycles(dut.clk, 200)
    fresh = tb.decoder.records[before:]
    tags = [r.header["tag"] for r in fresh]
    tb.log.info("%d records after release with tags %s, %d cut records discarded", len(fresh), sorted(set(tags)), tb.decoder.cut)
    assert cfg["tag"] not in tags, "a record of the replay cut by rst_n left after the release"
    assert not any(r.header["abort"] for r in tb.decoder.records), "rst_n produced an abort record"
    assert tb.decoder.cut == 1, f"{tb.decoder.cut} cut records, the one that rst_n cut expected"
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    assert all(r.header["burst_id"] == 0 and r.header["fallback"] == 0 for r in fresh), "the burst after rst_n is not burst 0 stored in an empty store"
    await check_counters(tb, CNT_BURSTS=1, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)


async def block_run(tb, cfg, scenarios):
    """Send bursts far enough apart that each one finds the store empty, compare every record with the model and wait for them.

    Returns the stream and (burst id, placed burst) of every burst that the model admits.
    """
    lead = tracking.lead_vectors(cfg)
    gap = lead + (2 + cfg["num_symbols"]) * (airif.fft_size(cfg) + cfg["cp_len"])
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=gap, lead=lead)
    items = [ExpectedBurst(cfg, placed.burst) for placed in stream.bursts]
    for item in items:
        tb.scoreboard.expect(item)
    tb.log.info("sending %d bursts of N=%d CP=%d S=%d M=%d, %d vectors apart", len(scenarios), airif.fft_size(cfg), cfg["cp_len"], cfg["num_symbols"], cfg["track_period"], gap)
    tb.send(stream.re, stream.im)

    # Match the model's admitted bursts to the sent ones by their start
    admitted = [t for t in tb.stream.run.bursts if t.admitted]
    locked = []
    for number, (item, placed) in enumerate(zip(items, stream.bursts)):
        trace = next((t for t in admitted if abs(t.start - placed.start) <= cfg["acq_window"]), None)
        item.locks = trace is not None
        if trace is not None:
            assert trace.stored, f"the model did not store burst {number}"
            locked.append((trace.burst_id, placed))
        else:
            tb.log.info("burst %d misses lock in the model, so it is left out", number)
    assert locked, "no burst locked"
    count = cfg["num_symbols"] * len(locked)
    await tb.drain_inputs()
    got = await tb.wait_records(count, 4 * period_clocks(cfg) * (2 + cfg["num_symbols"]) + 40_000)
    await ClockCycles(tb.dut.clk, 100)
    tb.log.info("received %d of %d records, %d compared with the model, %d bit errors in %d bits", got, count, tb.scoreboard.model_checked, tb.scoreboard.bit_errors, tb.scoreboard.bits)
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    return stream, locked


@cocotb.test()
async def target3_block(dut):
    """Target 3 in block mode: EVM of the replayed records within 0.5 dB of the float64 model."""
    fft_log2 = env_int("HM_FFT_LOG2", 7)
    bursts = env_int("HM_BURSTS", 1)
    tb = await bench(dut, seed=509 + fft_log2, ports=False, records=True, watchdog_cycles=400_000)
    tracking.require_loop(tb)

    # The store holds 62 N n_act samples only up to N n_act = 264, so N = 128 runs on two antennas and N = 256 on one
    ant_mask = 0x3 if fft_log2 == 7 else 0x1
    cfg = tracking.tracking_config(fft_log2, ant_mask=ant_mask, block_mode=1, tag=0x5C)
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
    stream, locked = await block_run(tb, cfg, scenarios)
    check_delivery(tb)
    for number, _ in locked:
        check_flags(tb, number, 0)
        check_replay_words(tb, number, cfg["num_symbols"] + 1)
    tracking.check_monitors(tb, [(b, cfg) for b, _ in locked])
    replay_updates = [u for _, u in tb.taps.seen["upd"] if u["replay"]]
    assert not replay_updates, f"{len(replay_updates)} frequency updates for the replay context, whose offset loop does not run"

    # Run the float64 block processing: the live pass sets the final word, the replay derotates with it throughout
    rtl = equalized_points(tb.taps)
    totals = np.zeros(4)
    n_fft = airif.fft_size(cfg)
    antennas = airif.antennas(cfg)
    for number, placed in locked:
        live = tracking.float_receiver(tb, cfg, stream, number)
        _, first_time = tb.nco.words[(0, number, KIND_CES1, 0)]
        final = live.symbols[-1].freq
        rx = [(np.asarray(stream.re[a], dtype=float) + 1j * np.asarray(stream.im[a], dtype=float)) / 2048.0 for a in antennas]
        start = first_time - 2 * n_fft - cfg["cp_len"] + 4
        result = reference.Receiver(cfg, landing=tracking.LANDING_SYMBOLS, spec=True, track=False).run(rx, start=start, epsilon=final)
        replay_word = tb.nco.words[(1, number, KIND_CES1, 0)][0]
        tb.log.info("burst %d: final offset %.5f subcarrier (float64), replay word %d (RTL, %.5f)", number, final, replay_word, replay_word / 2**32 * n_fft)
        parts = np.zeros(4)
        for d, sym in enumerate(result.symbols):
            sent = placed.burst.points[d]
            parts += (*tracking.evm_parts(rtl[(number, d)], sent), *tracking.evm_parts(sym.points, sent))
        totals += parts
        tb.log.info("burst %d: RTL EVM %.2f dB, float %.2f dB", number, 10 * np.log10(parts[0] / parts[1]), 10 * np.log10(parts[2] / parts[3]))
    rtl_db = 10 * np.log10(totals[0] / totals[1])
    float_db = 10 * np.log10(totals[2] / totals[3])
    tb.log.info("target 3 in block mode at N=%d, mask 0x%x, %d of %d bursts: RTL EVM %.2f dB, float64 model %.2f dB, difference %+.2f dB, bound %.1f dB",
                n_fft, ant_mask, len(locked), bursts, rtl_db, float_db, rtl_db - float_db, tracking.TARGET3_BOUND_DB)
    assert abs(rtl_db - float_db) <= tracking.TARGET3_BOUND_DB, f"EVM {rtl_db:.2f} dB against the float model's {float_db:.2f} dB"


async def wait_inside_replay(tb, cfg, records):
    """Wait for `records` replayed records, then for an LLR beat inside the next one; returns whether one was seen."""
    dut = tb.dut
    limit = tb.stream.vectors * cfg["sample_period"] + 40 * period_clocks(cfg)
    waited = 0
    while len(tb.decoder.records) < records and waited < limit:
        await ClockCycles(dut.clk, 16)
        waited += 16
    for _ in range(4 * period_clocks(cfg)):
        await RisingEdge(dut.clk)
        if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value) and not int(dut.m_llr_tuser.value) and not int(dut.m_llr_tlast.value):
            return len(tb.decoder.records) >= records
    return False


@cocotb.test()
async def presetn_during_replay(dut):
    """presetn alone inside a replayed record: the replay goes on bit-exact, only the APB side returns to its reset values."""
    tb = await bench(dut, seed=512, watchdog_cycles=300_000)
    build = 0 if tb.num_antennas == 4 else 1
    cfg = block_config(7, 16, 0x3, 30, 0x60)
    cfg_next = dict(cfg, tag=0x61)
    timeout = 40_000
    await hm_regs.write(tb, "REPLAY_TIMEOUT", timeout)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_BURST_DONE)
    await configure(tb, cfg)
    await hm_regs.write_shadow(tb, cfg_next)
    queue(tb, cfg, [scenario(cfg, tb)], lead=tracking.lead_vectors(cfg))

    # Wait for a beat inside a replayed record
    inside = await wait_inside_replay(tb, cfg, 4)
    before = len(tb.decoder.records)
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    free, pending = await tb.probe.status()
    await tb.probe.pause()
    tb.log.info("presetn after %d records of burst 0, inside a record %s, store_free %d, replay_pending %d", before, inside, free, pending)
    assert inside and pending, "no replayed record was leaving, so presetn did not fall inside a replay"

    # Pulse presetn alone for six clocks
    await FallingEdge(dut.clk)
    dut.presetn.value = 0
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.presetn.value = 1

    # Read in the first cycle after release, then the rest of the APB side
    enable = await hm_regs.read(tb, "IRQ_ENABLE")
    status = await hm_regs.read(tb, "IRQ_STATUS")
    shadow = await hm_regs.read_shadow(tb)
    kept_timeout = await hm_regs.read(tb, "REPLAY_TIMEOUT")
    ctrl = await hm_regs.read(tb, "CTRL")
    tb.probe.resume()
    still_pending = (await tb.probe.status())[1]
    tb.log.info("after presetn: IRQ_ENABLE 0x%03x, IRQ_STATUS 0x%03x, shadow tag 0x%02x, REPLAY_TIMEOUT %d, CTRL 0x%x, replay_pending %d",
                enable, status, shadow["tag"], kept_timeout, ctrl, still_pending)
    assert enable == 0 and status == 0, f"IRQ_ENABLE 0x{enable:x} and IRQ_STATUS 0x{status:x} after presetn, reset value 0"
    default = hm_regs.shadow_fields(hm_regs.default_config(build))
    wrong = {name: (shadow[name], value) for name, value in default.items() if shadow[name] != value}
    assert not wrong, f"shadow fields (read, reset value) after presetn: {wrong}"
    assert kept_timeout == timeout, f"REPLAY_TIMEOUT reads {kept_timeout} after presetn, which does not reset it"
    assert ctrl & hm_regs.CTRL_ENABLE, f"CTRL 0x{ctrl:x} lost ENABLE, which presetn does not reset"
    assert still_pending, "the replay was no longer pending after presetn"

    # Check that the replay finished whole and bit-exact
    count = cfg["num_symbols"]
    await tb.drain_inputs()
    await finish(tb, count, 40 * count * period_clocks(cfg) + 40_000)
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    check_delivery(tb)
    check_flags(tb, 0, 0)
    frames = 2 + count
    assert len(tb.probe.takes) == frames and not tb.probe.aborts, f"{len(tb.probe.takes)} of {frames} replay frames taken, {len(tb.probe.aborts)} aborts"
    check_replay_words(tb, 0, frames - 1)
    await check_counters(tb, CNT_BURSTS=1, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)
    await check_last_burst(tb, count, 0, 0)

    # BURST_DONE comes after the reset, so it is set but no longer enabled
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("after the replay: IRQ_STATUS 0x%03x, irq %d", status, int(dut.irq.value))
    assert status & IRQ_BURST_DONE and not int(dut.irq.value), f"IRQ_STATUS 0x{status:x}, irq {int(dut.irq.value)}"

    # Commit again and send a burst that must be stored and replayed as usual
    await hm_regs.write(tb, "IRQ_STATUS", status)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_BURST_DONE)
    await configure(tb, cfg_next)
    queue(tb, cfg_next, [scenario(cfg_next, tb)], lead=100)
    await tb.drain_inputs()
    await finish(tb, 2 * count, 40 * count * period_clocks(cfg) + 40_000)
    assert tb.scoreboard.model_checked == 2 * count, f"{tb.scoreboard.model_checked} of {2 * count} records compared with the model"
    check_delivery(tb)
    check_flags(tb, 1, 0)
    tags = {r.header["tag"] for r in burst_records(tb, 1)}
    assert tags == {cfg_next["tag"]}, f"burst 1 records carry tags {tags}"
    assert len(tb.probe.takes) == 2 * frames and not tb.probe.aborts, f"{len(tb.probe.takes)} of {2 * frames} replay frames taken"
    check_replay_words(tb, 1, frames - 1)
    await check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0, CNT_REPLAY_TIMEOUTS=0)
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("after the second burst: IRQ_STATUS 0x%03x, irq %d", status, int(dut.irq.value))
    assert status & IRQ_BURST_DONE and int(dut.irq.value), f"IRQ_STATUS 0x{status:x}, irq {int(dut.irq.value)}"
