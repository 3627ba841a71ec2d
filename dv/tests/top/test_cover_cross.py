"""Cover-point tests of hm_top"""

import itertools
import os

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, Timer
from cocotbext.axi import AxiStreamFrame

import hm_env
import hm_regs
from hm_model import airif, channel, receiver, stimulus
from hm_runner import BUILD, run_cocotb
from test_top import top_sources

SEED = 71
SNR_DB = 30.0
GAP_VECTORS = 200
EDGE_VECTORS = 600
STORE_DEPTH = 16384
MODES = {"both": (0, 1), "successive": (0,), "block": (1,)}

# Prefix of each size, so that the three prefix bins are all hit
PREFIX = {7: "shortest", 8: "longest", 9: "between", 10: "longest", 11: "shortest"}

# Data symbols per burst, one at the two largest sizes to keep the runs short
MAX_SYMBOLS = {7: 2, 8: 2, 9: 2, 10: 1, 11: 1}

# Simulations as FFT size and modes, N = 2048 split in two to keep each run near three minutes of one core
CASES = [(7, "both"), (8, "both"), (9, "both"), (10, "both"), (11, "successive"), (11, "block")]


def prefix_length(fft_log2, kind, rng):
    n_fft = 1 << fft_log2
    if kind == "shortest":
        return n_fft // 16
    if kind == "longest":
        return n_fft // 4
    return int(rng.integers(n_fft // 16 + 1, n_fft // 4))


def antenna_mask(fft_log2, rng):
    """One or two antennas, so that a block-mode burst passes REPLAY_SLOT at R = 4.

    Two stored bursts must also fit the store at once, because the model
    releases an entry later than the design does, and both must agree on
    every fit.
    """
    n_fft = 1 << fft_log2
    largest = min(2, STORE_DEPTH // 2 // ((2 + MAX_SYMBOLS[fft_log2]) * n_fft))
    count = int(rng.integers(1, largest + 1))
    return int(rng.choice([0x3, 0x5, 0x6, 0x9, 0xA, 0xC] if count == 2 else [0x1, 0x2, 0x4, 0x8]))


def burst_config(fft_log2, cp_len, ant_mask, modulation, block_mode, tag, rng):
    """Occupied band of 80% with pilot pairs spread across it, and a random M and symbol count."""
    n_fft = 1 << fft_log2
    half = int(0.4 * n_fft)
    pairs = 8 if n_fft >= 512 else 4
    step = 2 * half / pairs
    bins = [int(round(-half + (i + 0.5) * step)) for i in range(pairs)]
    bins = [k - 2 if k in (-1, 0) else k for k in bins]
    cfg = airif.make_config(
        tag=tag,
        fft_log2=fft_log2,
        cp_len=cp_len,
        ant_mask=ant_mask,
        occ_half=half,
        pilot_bin=bins,
        modulation=modulation,
        block_mode=block_mode,
        num_symbols=int(rng.integers(1, MAX_SYMBOLS[fft_log2] + 1)),
        track_period=int(rng.integers(2, 9)),
        det_plateau=min(32, n_fft // 16),
    )
    problem = airif.check_pilot_map(cfg)
    assert problem is None, f"pilot map {bins}: {problem}"
    return cfg


def queue_burst(tb, cfg, lead, tail):
    """Queue one burst without running the model, which runs once over the whole stream at the end."""
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB)
    stream = stimulus.burst_stream([cfg], [scenario], tb.num_antennas, tb.rng, lead=lead, tail=tail)
    tb.scoreboard.expect(hm_env.ExpectedBurst(cfg, stream.bursts[0].burst))
    tb.stream.append(stream.re, stream.im)
    for a in range(tb.num_antennas):
        words = [channel.pack_sample(r, i) for r, i in zip(stream.re[a], stream.im[a])]
        tb.sources[a].send_nowait(AxiStreamFrame(words))
    return stream.length


@cocotb.test()
async def cross_bursts(dut):
    """One short burst for every modulation and mode of HM_MODES at the size of HM_FFT_LOG2, each record bit-exact with the model."""
    fft_log2 = int(os.environ.get("HM_FFT_LOG2", "7"))
    modes = os.environ.get("HM_MODES", "both")
    seed = SEED + 2 * fft_log2 + (modes == "block")
    rng = np.random.default_rng(seed)
    tb = hm_env.Testbench(dut, build=0, seed=seed)
    await tb.start()
    n_fft = 1 << fft_log2
    cp_len = prefix_length(fft_log2, PREFIX[fft_log2], rng)
    ant_mask = antenna_mask(fft_log2, rng)
    pairs = list(itertools.product(range(5), MODES[modes]))
    order = rng.permutation(len(pairs))
    tb.log.info("N=%d CP=%d mask 0x%x, %d bursts", n_fft, cp_len, ant_mask, len(pairs))

    # Commit each set while the inputs are idle, so that it applies at the vector the model is given
    records = 0
    for number, index in enumerate(order):
        modulation, block_mode = pairs[index]
        cfg = burst_config(fft_log2, cp_len, ant_mask, modulation, block_mode, number + 1, rng)
        await tb.drain_inputs()
        status = await hm_regs.configure(tb, cfg)
        assert status == 0, f"tag {cfg['tag']} rejected with reason {status}"
        if tb.stream.vectors == 0:
            tb.stream.activations = tb.stream.activations[-1:]

        # Keep the first burst past the detector's blind time after reset
        lead = 2 * n_fft + EDGE_VECTORS if number == 0 else GAP_VECTORS
        tail = EDGE_VECTORS if number == len(order) - 1 else 0
        length = queue_burst(tb, cfg, lead, tail)
        records += cfg["num_symbols"]
        tb.log.info("burst %d: %s, %s, M=%d, S=%d, %d vectors", number, airif.MODULATION_NAMES[modulation],
                    "block" if block_mode else "successive", cfg["track_period"], cfg["num_symbols"], length)

    # Wait for the last replay, then compare every record with one model run
    await tb.drain_inputs()
    period = (n_fft + cp_len) * cfg["sample_period"]
    got = await tb.wait_records(records, 12 * period + 20_000)
    await ClockCycles(dut.clk, 200)
    tb.log.info("received %d of %d records, running the model over %d vectors", got, records, tb.stream.vectors)
    run = tb.stream.evaluate()
    assert run is not None, "the model cannot predict this stream"
    tb.scoreboard.set_model(run, tb.stream)
    for record in tb.decoder.records:
        tb.scoreboard.check_model(record)
    tb.log.info("%d records compared with the model, %d bit errors in %d bits",
                tb.scoreboard.model_checked, tb.scoreboard.bit_errors, tb.scoreboard.bits)
    tb.assert_clean()
    assert tb.scoreboard.model_checked == records, f"{tb.scoreboard.model_checked} of {records} records compared with the model"


async def access_first_ready_cycle(tb, name, data=None):
    """Drive one APB access by hand with its setup phase in the first cycle in which pready is high.

    Returns (prdata, pslverr, pready) of the access phase.
    """
    dut = tb.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.pready.value):
            break
    await Timer(1, "ps")
    dut.paddr.value = hm_regs.ADDRESS[name]
    dut.pwrite.value = int(data is not None)
    dut.pwdata.value = data or 0
    dut.pstrb.value = 0xF if data is not None else 0
    dut.psel.value = 1
    dut.penable.value = 0
    await FallingEdge(dut.clk)
    dut.penable.value = 1
    await ReadOnly()
    result = (int(dut.prdata.value), int(dut.pslverr.value), int(dut.pready.value))
    await FallingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    return result


async def pulse_reset(tb, name, clocks=6):
    dut = tb.dut
    await FallingEdge(dut.clk)
    getattr(dut, name).value = 0
    await ClockCycles(dut.clk, clocks)
    await FallingEdge(dut.clk)
    getattr(dut, name).value = 1


@cocotb.test()
async def access_after_each_reset(dut):
    """A read and a write whose setup phase falls in the first cycle after rst_n alone and presetn alone end."""
    tb = hm_env.Testbench(dut, build=0, seed=SEED)
    await tb.start()
    await hm_regs.write(tb, "IRQ_ENABLE", 0x155)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE)

    # Read ID, then write IRQ_ENABLE, each right after presetn
    await pulse_reset(tb, "presetn")
    data, error, ready = await access_first_ready_cycle(tb, "ID")
    tb.log.info("read after presetn: 0x%08x, pslverr %d, pready %d", data, error, ready)
    assert (data, error, ready) == (hm_regs.ID_VALUE, 0, 1), "read in the first cycle after presetn failed"
    await pulse_reset(tb, "presetn")
    _, error, ready = await access_first_ready_cycle(tb, "IRQ_ENABLE", 0x2AA)
    assert (error, ready) == (0, 1), "write in the first cycle after presetn failed"
    value = await hm_regs.read(tb, "IRQ_ENABLE")
    tb.log.info("write after presetn: IRQ_ENABLE reads 0x%03x", value)
    assert value == 0x2AA, f"IRQ_ENABLE reads 0x{value:x} after a write in the first cycle after presetn"
    ctrl = await hm_regs.read(tb, "CTRL")
    assert ctrl & hm_regs.CTRL_ENABLE, "presetn cleared CTRL.ENABLE"

    # Write CTRL.ENABLE, which rst_n clears, then read ID, each right after rst_n
    await pulse_reset(tb, "rst_n")
    tb.reset_model(hm_regs.default_config(0))
    _, error, ready = await access_first_ready_cycle(tb, "CTRL", hm_regs.CTRL_ENABLE)
    assert (error, ready) == (0, 1), "write in the first cycle after rst_n failed"
    ctrl = await hm_regs.read(tb, "CTRL")
    tb.log.info("write after rst_n: CTRL reads 0x%x", ctrl)
    assert ctrl & hm_regs.CTRL_ENABLE, f"CTRL reads 0x{ctrl:x} after a write of ENABLE in the first cycle after rst_n"
    await pulse_reset(tb, "rst_n")
    data, error, ready = await access_first_ready_cycle(tb, "ID")
    tb.log.info("read after rst_n: 0x%08x, pslverr %d, pready %d", data, error, ready)
    assert (data, error, ready) == (hm_regs.ID_VALUE, 0, 1), "read in the first cycle after rst_n failed"


@cocotb.test()
async def pilot_count_reason(dut):
    """Sets with no pilot pair and with 17 are rejected with PILOT_COUNT, and a legal set is accepted after them."""
    tb = hm_env.Testbench(dut, build=0, seed=SEED)
    await tb.start()
    good = airif.make_config(tag=0x21)
    status = await hm_regs.configure(tb, good)
    assert status == 0, f"legal set rejected with reason {status}"

    # Commit each pair count, with the legal set's pilot bins in the registers
    for pairs in (0, 17):
        bad = dict(good, tag=0x77, pilot_pairs=pairs)
        status = await hm_regs.configure(tb, bad, wait=False)
        tb.log.info("%d pilot pairs: reason %d", pairs, status)
        assert status == hm_regs.REASONS["PILOT_COUNT"], f"{pairs} pilot pairs gave reason {status}"
    rejects = await hm_regs.read(tb, "CNT_REJECTS")
    assert rejects == 2, f"CNT_REJECTS reads {rejects} after two rejected sets"
    status = await hm_regs.configure(tb, dict(good, tag=0x22))
    assert status == 0, f"legal set rejected with reason {status} after the rejections"


# Clocks from a complete sample vector to the candidate pulse at hm_ctrl, a first guess only
CANDIDATE_LATENCY = 35


@cocotb.test()
async def commit_next_to_candidate(dut):
    """Commits that end in the clock before the candidate and in its clock leave the burst on its old set."""
    tb = hm_env.Testbench(dut, build=0, seed=SEED + 3)
    await tb.start()
    tb.track_arrivals()
    current = dict(hm_regs.default_config(0), tag=0x10, num_symbols=1)
    other = dict(current, tag=0x11, smooth_span=5)
    stream = stimulus.burst_stream([current], [channel.Scenario(epsilon=3.3, snr_db=SNR_DB)], tb.num_antennas, tb.rng, tail=200)
    burst = stream.bursts[0].burst
    period = current["sample_period"]

    # Note the commit pulse and the candidate pulse of every clock
    pulses = {"commit": [], "candidate": []}

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            if int(dut.u_top.u_ctrl.commit.value):
                pulses["commit"].append(tb.cycle)
            if int(dut.u_top.cand_valid.value):
                pulses["candidate"].append(tb.cycle)

    cocotb.start_soon(watch())

    # Measure the clocks from a write call to the end of its access phase
    await hm_regs.write_shadow(tb, current)
    called = tb.cycle
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    await ClockCycles(dut.clk, 4)
    lead = tb.commit_cycles[-1] - called
    assert await hm_regs.commit_result(tb) == 0
    tb.applied(current)
    tb.model_unknown("commits land at chosen clocks inside the stream")

    # Take the first guess of the candidate clock from the model, then from each run
    run = receiver.run_stream(stream.re, stream.im, [(0, current)], receiver.Options(num_antennas=tb.num_antennas))
    assert run.bursts, "the model finds no candidate in the stream"
    candidate_offset = period * run.bursts[0].candidate.time + CANDIDATE_LATENCY
    landing_error = 0
    targets = [-1, 0]
    for attempt in range(8):
        if not targets:
            break
        await ClockCycles(dut.clk, 2000)
        await hm_regs.write_shadow(tb, other)
        tb.scoreboard.expect(hm_env.ExpectedBurst(current, burst, alternatives=[other]))
        base = len(tb.arrivals)
        tb.send(stream.re, stream.im)
        while len(tb.arrivals) <= base:
            await ClockCycles(dut.clk, 1)
        requested = tb.arrivals[base] + candidate_offset + targets[0] - landing_error
        await hm_regs.commit_at(tb, requested, lead)
        assert await hm_regs.commit_result(tb) == 0
        await tb.drain_inputs()
        await tb.wait_records(len(tb.decoder.records) + 1, 40_000)

        # Check the burst's set and where the commit landed
        candidate = next(c for c in pulses["candidate"] if c > tb.arrivals[base])
        landed = pulses["commit"][-1]
        item = tb.scoreboard.expected[-1]
        tags = sorted({r.header["tag"] for r in item.records})
        tb.log.info("attempt %d: commit %+d clocks from the candidate (aimed at %+d), burst left under %s",
                    attempt, landed - candidate, targets[0], [hex(t) for t in tags])
        assert tags == [current["tag"]], f"a commit {landed - candidate:+d} clocks from the candidate changed the burst's set"
        if landed - candidate == targets[0]:
            targets.pop(0)
        landing_error = landed - requested
        candidate_offset = candidate - tb.arrivals[base]
        current, other = other, current
    tb.assert_clean()
    assert not targets, f"no commit landed {targets} clocks from the candidate"


# One simulation per case on the large build
@pytest.mark.parametrize("fft_log2,modes", CASES, ids=[f"n{1 << n}_{modes}" for n, modes in CASES])
def test_cover_cross(fft_log2, modes):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="test_cover_cross",
        parameters={"Build": 0},
        testcase="cross_bursts",
        seed=SEED + fft_log2,
        extra_env={"HM_BUILD": "0", "HM_FFT_LOG2": str(fft_log2), "HM_MODES": modes},
        test_dir=BUILD / "top" / f"run_cover_cross_{fft_log2}_{modes}",
    )


@pytest.mark.parametrize("seed", [SEED, SEED + 1])
def test_access_after_each_reset(seed):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="test_cover_cross",
        parameters={"Build": 0},
        testcase="access_after_each_reset",
        seed=seed,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_cover_access_after_reset_{seed}",
    )


def test_pilot_count_reason():
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="test_cover_cross",
        parameters={"Build": 0},
        testcase="pilot_count_reason",
        seed=SEED + 2,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / "run_cover_pilot_count",
    )


def test_commit_next_to_candidate():
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="test_cover_cross",
        parameters={"Build": 0},
        testcase="commit_next_to_candidate",
        seed=SEED + 3,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / "run_cover_commit_next_to_candidate",
    )
