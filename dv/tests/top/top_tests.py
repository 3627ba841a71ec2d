"""Top-level cocotb tests of hm_top."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotbext.axi import AxiStreamFrame

import hm_regs
import latency_tests as latency
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, receiver, stimulus
from hm_model import float as reference

BUILD = int(os.environ.get("HM_BUILD", "0"))
FULL = os.environ.get("HM_FULL") == "1"
HIGH_SNR_DB = 30.0


async def bench(dut, seed=1, **kwargs):
    tb = Testbench(dut, build=BUILD, seed=seed, **kwargs)
    await tb.start()
    return tb


def first_config(**fields):
    """Large build, four antennas at 24 Msps, N = 512, CP = 64; two antennas on the small build."""
    if BUILD == 1:
        fields.setdefault("ant_mask", 0x3)
    return airif.make_config(**fields)


def symbol_cycles(cfg, symbols):
    """Clocks that `symbols` symbol periods of `cfg` take on the input."""
    return symbols * (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"]


async def send_and_check(tb, cfgs, scenarios, gap=600, allow_missing=False, lead=None):
    """Send the bursts, wait for every record and check them."""
    stream = stimulus.burst_stream(cfgs, scenarios, tb.num_antennas, tb.rng, gap=gap, lead=lead)
    before = len(tb.decoder.records)
    records = 0
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(placed.burst.cfg, placed.burst))
        records += placed.burst.cfg["num_symbols"]
    tb.log.info("sending %d bursts, %d vectors, expecting %d records", len(cfgs), stream.length, records)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    budget = 4 * symbol_cycles(cfgs[-1], 8) + 20_000
    got = await tb.wait_records(before + records, budget) - before
    tb.log.info("received %d records, %d bit errors in %d bits", got, tb.scoreboard.bit_errors, tb.scoreboard.bits)
    tb.assert_clean(allow_missing)
    return stream


@cocotb.test()
async def smoke_burst(dut):
    """One 64-QAM burst at 30 dB leaves as eight whole records with no bit error."""
    tb = await bench(dut)
    cfg = first_config()
    await hm_regs.configure(tb, cfg)
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=10.3, snr_db=HIGH_SNR_DB)])
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors"


@cocotb.test()
async def random_bursts_all_modulations(dut):
    """Random bursts at the first configuration for every modulation, random offsets."""
    tb = await bench(dut, seed=2)
    per_mod = 6 if FULL else 1
    for modulation in range(5):
        cfg = first_config(modulation=modulation, tag=modulation + 1, num_symbols=4)
        await hm_regs.configure(tb, cfg)
        scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB) for _ in range(per_mod)]
        tb.log.info("%s: %d bursts", airif.MODULATION_NAMES[modulation], per_mod)
        await send_and_check(tb, [cfg] * per_mod, scenarios)
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors"


@cocotb.test()
async def back_to_back(dut):
    """Bursts separated by a single prefix length all leave whole and in order."""
    tb = await bench(dut, seed=3)
    cfg = first_config(num_symbols=6)
    await hm_regs.configure(tb, cfg)
    count = 8 if FULL else 4
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB) for _ in range(count)]

    # Lead the first burst past the detector's blind time after reset, then keep one prefix between bursts
    lead = 2 * airif.fft_size(cfg) + 600
    await send_and_check(tb, [cfg] * count, scenarios, gap=cfg["cp_len"], lead=lead)


@cocotb.test()
async def output_backpressure(dut):
    """Random, bursty and long hold-off patterns on m_llr_tready lose and reorder nothing."""
    tb = await bench(dut, seed=4, watchdog_cycles=400_000)
    cfg = first_config(num_symbols=6, modulation=airif.QAM16)
    await hm_regs.configure(tb, cfg)
    for pattern in ("random", "bursty", "holdoff"):
        tb.log.info("backpressure pattern %s", pattern)
        tb.set_backpressure(pattern)
        tb.idle_allowed = pattern == "holdoff"
        count = 2 if FULL else 1
        scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB) for _ in range(count)]
        await send_and_check(tb, [cfg] * count, scenarios)
    tb.set_backpressure("none")


async def wait_inside_record(tb, beat):
    """Return at the clock edge that takes beat number `beat` of a record."""
    dut = tb.dut
    count = None
    while True:
        await RisingEdge(dut.clk)
        if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value):
            if int(dut.m_llr_tuser.value):
                count = 0
            elif count is not None:
                count += 1
                if count == beat:
                    return


@cocotb.test()
async def rst_n_mid_traffic(dut):
    """rst_n alone inside a record, then an APB access and a burst in the first cycle after release."""
    tb = await bench(dut, seed=5)
    cfg = first_config(num_symbols=6)
    await hm_regs.configure(tb, cfg)
    stream = stimulus.burst_stream([cfg] * 2, [channel.Scenario(epsilon=3.7, snr_db=HIGH_SNR_DB)] * 2, tb.num_antennas, tb.rng)
    tb.send(stream.re, stream.im)
    beat = int(tb.rng.integers(1, len(airif.data_subcarriers(cfg)) - 1))
    tb.log.info("waiting for beat %d of a record", beat)
    await wait_inside_record(tb, beat)
    records_before = len(tb.decoder.records)

    # Pulse rst_n alone and drop the samples the sources still hold
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for src in tb.sources:
        src.clear()
    await ClockCycles(dut.clk, 8)
    assert not int(dut.m_llr_tvalid.value), "m_llr_tvalid high during rst_n"
    assert all(not int(getattr(dut, f"s_ant{a}_tready").value) for a in range(tb.num_antennas)), "s_ant_tready high during rst_n"

    # Start the default set's stream from the first cycle after release
    cfg_after = hm_regs.default_config(BUILD)
    again = stimulus.burst_stream([cfg_after] * 2, [channel.Scenario(epsilon=-21.2, snr_db=HIGH_SNR_DB)] * 2, tb.num_antennas, tb.rng, gap=0)
    old_scoreboard = tb.scoreboard
    tb.scoreboard = type(tb.scoreboard)(tb.log)
    tb.reset_model(cfg_after)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    tb.send(again.re, again.im)

    # ENABLE is cleared by rst_n, so the first access after release sets it again
    enable_write = cocotb.start_soon(hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE))

    # Count the clocks until the ports take transfers again
    waited = 0
    while not int(dut.s_ant0_tready.value) and waited < 16:
        await RisingEdge(dut.clk)
        waited += 1
    await enable_write
    ident = await hm_regs.read(tb, "ID")
    tb.log.info("s_ant_tready rose %d clocks after release, ID reads 0x%08x", waited, ident)
    assert ident == hm_regs.ID_VALUE, f"ID register reads 0x{ident:08x} after rst_n"
    assert waited < 16, "s_ant_tready stays low after rst_n"

    # The detector is blind for 2N vectors after reset, so the model decides which burst is admitted
    run = tb.stream.run
    admitted = [t.start for t in run.bursts if t.admitted] if run is not None else []
    for placed in again.bursts:
        locks = any(abs(start - placed.start) <= 2 for start in admitted)
        tb.log.info("burst at vector %d: model admits it %s", placed.start, locks)
        tb.scoreboard.expect(ExpectedBurst(cfg_after, placed.burst, locks=locks))
    expected = len(run.records) if run is not None else cfg_after["num_symbols"]
    tb.log.info("%d records compared with the model before rst_n, %d expected after", old_scoreboard.model_checked, expected)
    await tb.drain_inputs()
    await tb.wait_records(records_before + expected, 4 * symbol_cycles(cfg_after, 2 * cfg_after["num_symbols"] + 8) + 20_000)

    # The default set's plateau length is about one N=128 training block, so follow with a burst that must lock
    await hm_regs.configure(tb, cfg)
    n_fft = airif.fft_size(cfg)
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=-21.2, snr_db=HIGH_SNR_DB)], gap=2 * n_fft + 600)
    fresh = tb.decoder.records[records_before:]
    tb.log.info("%d records after release, %d cut records discarded", len(fresh), tb.decoder.cut)
    assert tb.decoder.cut >= 1, "the decoder saw no cut record"
    assert fresh, "no record after release"
    assert fresh[0].header["burst_id"] == 0, f"first burst id after rst_n is {fresh[0].header['burst_id']}"
    tb.assert_clean()


@cocotb.test()
async def presetn_mid_traffic(dut):
    """presetn alone during a burst leaves the datapath undisturbed and clears only the APB side."""
    tb = await bench(dut, seed=6)
    cfg = first_config(num_symbols=8, tag=0x5A)
    await hm_regs.configure(tb, cfg)
    stream = stimulus.burst_stream([cfg] * 2, [channel.Scenario(epsilon=-7.1, snr_db=HIGH_SNR_DB)] * 2, tb.num_antennas, tb.rng)
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    tb.send(stream.re, stream.im)
    await ClockCycles(dut.clk, 4 * (stream.bursts[0].start + 3 * airif.fft_size(cfg)))

    # Pulse presetn alone while the first burst streams
    tb.log.info("pulsing presetn")
    await FallingEdge(dut.clk)
    dut.presetn.value = 0
    await ClockCycles(dut.clk, 6)
    await FallingEdge(dut.clk)
    dut.presetn.value = 1
    ident = await hm_regs.read(tb, "ID")
    assert ident == hm_regs.ID_VALUE, f"ID register reads 0x{ident:08x} after presetn"
    shadow = await hm_regs.read_shadow(tb)
    expected = hm_regs.default_config(BUILD)
    assert shadow["tag"] == expected["tag"], "shadow tag survived presetn"

    await tb.drain_inputs()
    await tb.wait_records(2 * cfg["num_symbols"], 4 * symbol_cycles(cfg, 12) + 20_000)
    tb.assert_clean()
    assert tb.scoreboard.bit_errors == 0


@cocotb.test()
async def register_access(dut):
    """Reset values, read-back of every shadow field and PSLVERR on unmapped addresses."""
    tb = await bench(dut, seed=7)
    await hm_regs.check_reset_values(tb, BUILD)
    cfg = first_config(tag=0x33, modulation=airif.QAM256, num_symbols=77, pilot_bin=[-180, -100, 40, 170])
    await hm_regs.write_shadow(tb, cfg)
    back = await hm_regs.read_shadow(tb)
    for name, value in hm_regs.shadow_fields(cfg).items():
        assert back[name] == value, f"shadow field {name} reads {back[name]}, wrote {value}"
    for address in hm_regs.unmapped_addresses():
        await hm_regs.expect_slverr(tb, address)
    tb.log.info("register map checked")


IRQ = {
    "COMMIT_APPLIED": 1 << 0,
    "COMMIT_REJECTED": 1 << 1,
    "BURST_ADMITTED": 1 << 2,
    "BURST_DONE": 1 << 9,
}


@cocotb.test()
async def register_rules(dut):
    """Byte strobes, reserved bits, write-only bits, PSLVERR side effects, BUSY and a shadow write while a commit waits."""
    tb = await bench(dut, seed=14)

    # Write only the low byte of a shadow register
    await hm_regs.write(tb, "CFG_SYMBOLS", 0x155)
    await tb.apb.write(hm_regs.ADDRESS["CFG_SYMBOLS"], 0x2AA, strb=0b0001)
    value = await hm_regs.read(tb, "CFG_SYMBOLS")
    tb.log.info("CFG_SYMBOLS after a low-byte write of 0x2aa over 0x155 reads 0x%03x", value)
    assert value == 0x1AA, f"byte-strobe write gave 0x{value:x}"

    # Check that unlisted shadow bits read zero and write-only bits read zero
    for register in ("CFG_TAG", "CFG_FFT", "CFG_ANT", "CFG_BAND", "CFG_MOD", "CFG_SYMBOLS", "CFG_ACQ", "CFG_DET"):
        await hm_regs.write(tb, register, 0xFFFFFFFF)
        value = await hm_regs.read(tb, register)
        legal = 0
        for name, (reg, lsb, width) in hm_regs.SHADOW.items():
            if reg == register:
                legal |= ((1 << width) - 1) << lsb
        assert value & ~legal == 0, f"{register} reads 0x{value:08x}, reserved bits set"
    await hm_regs.write(tb, hm_regs.PILOT_BASE, 0xFFFFFFFF)
    assert await hm_regs.read(tb, hm_regs.PILOT_BASE) == 0x7FF
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_CLEAR)
    ctrl = await hm_regs.read(tb, "CTRL")
    assert ctrl & (hm_regs.CTRL_COMMIT | hm_regs.CTRL_CLEAR) == 0, f"CTRL reads 0x{ctrl:x}, write-only bits visible"

    # Check that an access with PSLVERR changes nothing
    await hm_regs.write(tb, "IRQ_ENABLE", 0x155)
    await hm_regs.expect_slverr(tb, hm_regs.ADDRESS["IRQ_ENABLE"] + 1, write_access=True)
    await hm_regs.expect_slverr(tb, hm_regs.ADDRESS["STATUS"], write_access=True)
    assert await hm_regs.read(tb, "IRQ_ENABLE") == 0x155, "a write with PSLVERR changed IRQ_ENABLE"
    assert await hm_regs.read(tb, "STATUS") == 0, "a write with PSLVERR changed STATUS"

    # Hold a legal commit back with a burst, then commit again and rewrite the shadow
    first = first_config(tag=0x31, num_symbols=2, modulation=airif.QPSK)
    assert await hm_regs.configure(tb, first) == 0
    waiting = first_config(tag=0x32, num_symbols=2, modulation=airif.QPSK)
    stream = stimulus.burst_stream([first, waiting], [channel.Scenario(epsilon=2.5, snr_db=HIGH_SNR_DB)] * 2, tb.num_antennas, tb.rng)
    tb.model_unknown("the commit lands inside the stream")
    tb.scoreboard.expect(ExpectedBurst(first, stream.bursts[0].burst))
    tb.scoreboard.expect(ExpectedBurst(waiting, stream.bursts[1].burst, alternatives=[first]))
    tb.send(stream.re, stream.im)
    n_fft = airif.fft_size(first)
    inside_data = stream.bursts[0].start + 2 * n_fft + 2 * (n_fft + first["cp_len"]) + 64
    await ClockCycles(dut.clk, first["sample_period"] * inside_data)
    await hm_regs.write_shadow(tb, waiting)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    await ClockCycles(dut.clk, 8)
    status = await hm_regs.read(tb, "STATUS")
    tb.log.info("STATUS during the burst 0x%08x", status)
    assert hm_regs.field(status, 1, 1), "the commit does not wait while the burst streams"
    await hm_regs.write(tb, "CFG_TAG", 0x99)
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    await ClockCycles(dut.clk, 8)
    status = await hm_regs.read(tb, "STATUS")
    tb.log.info("STATUS after a second commit 0x%08x", status)
    assert hm_regs.field(status, 4, 5) == hm_regs.REASONS["BUSY"], "second commit not rejected as BUSY"
    assert hm_regs.field(status, 1, 1), "the first commit stopped waiting after BUSY"
    await tb.drain_inputs()
    await tb.wait_records(4, 4 * symbol_cycles(first, 20) + 20_000)
    tags = [r.header["tag"] for r in tb.decoder.records]
    tb.log.info("record tags %s", [hex(t) for t in tags])
    assert tags[:2] == [0x31, 0x31] and tags[2:] == [0x32, 0x32], "the shadow write or BUSY commit changed the pending set"
    assert await hm_regs.read(tb, "CFG_TAG") == 0x99, "the shadow lost a write made while a commit waited"
    tb.assert_clean()


@cocotb.test()
async def interrupt_and_w1c(dut):
    """IRQ_STATUS bits from commits and bursts, irq one clock after status and enable, W1C with byte strobes."""
    tb = await bench(dut, seed=15)

    # Allow the edge that ends the access phase, the status update and the irq register
    async def expect_irq(level, text):
        await ClockCycles(dut.clk, 4)
        assert int(dut.irq.value) == level, text

    cfg = first_config(num_symbols=2, modulation=airif.QPSK, tag=0x42)
    assert await hm_regs.configure(tb, cfg) == 0
    pending = await hm_regs.read(tb, "IRQ_STATUS")
    assert pending & IRQ["COMMIT_APPLIED"], f"IRQ_STATUS 0x{pending:x} after an applied commit"
    await expect_irq(0, "irq high with every enable clear")

    # Enable the applied bit and clear it with byte strobes
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ["COMMIT_APPLIED"])
    await expect_irq(1, "irq low with COMMIT_APPLIED pending and enabled")
    await tb.apb.write(hm_regs.ADDRESS["IRQ_STATUS"], 0xFFFFFFFF, strb=0b1110)
    assert await hm_regs.read(tb, "IRQ_STATUS") & IRQ["COMMIT_APPLIED"], "W1C with its byte strobe low cleared the bit"
    await hm_regs.write(tb, "IRQ_STATUS", IRQ["COMMIT_APPLIED"])
    assert not await hm_regs.read(tb, "IRQ_STATUS") & IRQ["COMMIT_APPLIED"], "W1C did not clear COMMIT_APPLIED"
    await expect_irq(0, "irq stays high after W1C")

    # Reject a set
    await hm_regs.write(tb, "IRQ_ENABLE", 0x3FF)
    status = await hm_regs.configure(tb, dict(cfg, modulation=7), wait=False)
    assert status == hm_regs.REASONS["MODULATION"]
    pending = await hm_regs.read(tb, "IRQ_STATUS")
    assert pending & IRQ["COMMIT_REJECTED"], f"IRQ_STATUS 0x{pending:x} after a rejection"
    await expect_irq(1, "irq low with COMMIT_REJECTED pending")
    await hm_regs.write(tb, "IRQ_STATUS", 0x3FF)
    await expect_irq(0, "irq high after every bit was cleared")

    # Run one burst and look for its admission and completion
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=-4.4, snr_db=HIGH_SNR_DB)])
    await ClockCycles(dut.clk, 200)
    pending = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("IRQ_STATUS after one burst 0x%03x", pending)
    assert pending & IRQ["BURST_ADMITTED"] and pending & IRQ["BURST_DONE"], f"IRQ_STATUS 0x{pending:x} after a burst"
    result = await hm_regs.read(tb, "LB_RESULT")
    assert hm_regs.field(result, 0, 10) == 2 and hm_regs.field(result, 21, 1), f"LB_RESULT 0x{result:08x}"
    await expect_irq(1, "irq low with burst bits pending")
    await hm_regs.write(tb, "IRQ_ENABLE", 0)
    await expect_irq(0, "irq high with every enable clear")
    assert await hm_regs.read(tb, "CNT_BURSTS") == 1
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_CLEAR)
    assert await hm_regs.read(tb, "CNT_BURSTS") == 0, "CLEAR left CNT_BURSTS set"
    tb.log.info("interrupt and W1C checked")


# Illegal sets: (reason name, fields that break exactly that rule)
ILLEGAL_SETS = (
    ("FFT_SIZE", {"fft_log2": 12}),
    ("FFT_SIZE", {"fft_log2": 6}),
    ("PREFIX", {"cp_len": 31}),
    ("PREFIX", {"cp_len": 129}),
    ("PERIOD", {"sample_period": 3}),
    ("ANT_MASK", {"ant_mask": 0}),
    ("OCC_HALF", {"occ_half": 224}),
    ("PILOT_RANGE", {"pilot_bin": [-201, -100, 50, 150]}),
    ("PILOT_RANGE", {"pilot_bin": [-1, -150, 60, 150]}),
    ("PILOT_OVERLAP", {"pilot_bin": [-150, -149, 60, 150]}),
    ("PILOT_SPAN", {"pilot_bin": [10, 20, 30, 40]}),
    ("MODULATION", {"modulation": 5}),
    ("SYMBOLS", {"num_symbols": 0}),
    ("TRACK_PERIOD", {"track_period": 1}),
    ("TRACK_PERIOD", {"track_period": 9}),
    ("SMOOTH_SPAN", {"smooth_span": 4}),
    ("ACQ_WINDOW", {"acq_window": 4}),
    ("ACQ_WINDOW", {"acq_window": 10}),
    ("REPLAY_FIT", {"block_mode": 1, "num_symbols": 7}),
    ("REPLAY_SLOT", {"block_mode": 1, "num_symbols": 2, "fft_log2": 7, "cp_len": 8, "occ_half": 50, "pilot_bin": [-40, 20], "ant_mask": 0xF, "_large_only": True}),
)

# FFT_SLOTS (5) cannot fail, because PERIOD already rejects R < 4 and no build has more than four antennas.


@cocotb.test()
async def commit_validation(dut):
    """Legal sets are accepted and used; every illegal set is rejected whole with its reason and the old set stays."""
    tb = await bench(dut, seed=8)
    good = first_config(tag=0x21)
    status = await hm_regs.configure(tb, good)
    assert status == 0, f"legal set rejected with reason {status}"
    for reason, fields in ILLEGAL_SETS:
        fields = dict(fields)
        if fields.pop("_large_only", False) and BUILD != 0:
            continue
        bad = dict(good, tag=0x77, **fields)
        bad["pilot_pairs"] = len(bad["pilot_bin"])
        status = await hm_regs.configure(tb, bad, wait=False)
        tb.log.info("illegal %-14s -> reason %d", reason, status)
        assert status == hm_regs.REASONS[reason], f"{fields} gave reason {status}, expected {reason}"

    # A burst after all rejections still runs on the last legal set
    await send_and_check(tb, [good], [channel.Scenario(epsilon=1.2, snr_db=HIGH_SNR_DB)])


# Clocks from the transfer that completes a vector at the antenna ports to the
# candidate pulse at hm_ctrl: skid buffer, FIFO and head register (3), join of four
# samples (3), conditioning (2) and the detector latency of 27 clocks.
CANDIDATE_LATENCY = 35


@cocotb.test()
async def commit_one_cycle_before_burst(dut):
    """Commits swept across a training block, down to one cycle before the candidate, never mix sets."""
    tb = await bench(dut, seed=9)
    tb.track_arrivals()
    old = first_config(tag=0x10, modulation=airif.QPSK, num_symbols=2)
    new = first_config(tag=0x11, modulation=airif.QPSK, num_symbols=2, smooth_span=5)
    stream = stimulus.burst_stream([old], [channel.Scenario(epsilon=5.5, snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng)
    burst = stream.bursts[0].burst
    period = old["sample_period"]

    # Measure the clocks from a write call to the end of its access phase
    await hm_regs.write_shadow(tb, old)
    called = tb.cycle
    await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE | hm_regs.CTRL_COMMIT)
    await ClockCycles(dut.clk, 4)
    lead = tb.commit_cycles[-1] - called
    assert await hm_regs.commit_result(tb) == 0
    tb.applied(old)
    tb.log.info("a commit write ends its access phase %d clocks after the call", lead)

    # Take the candidate vector from the model and check the predicted clock against a STATUS poll
    tb.scoreboard.expect(ExpectedBurst(old, burst))
    tb.send(stream.re, stream.im)
    run = tb.stream.run
    assert run is not None and run.bursts, "the model finds no candidate in the stream"
    offset_vector = run.bursts[0].candidate.time
    polled = await hm_regs.sequencer_busy_cycle(tb, 4 * stream.length)
    predicted = tb.arrivals[offset_vector] + CANDIDATE_LATENCY
    tb.log.info("candidate at vector %d, predicted at clock %d, STATUS poll saw it at clock %s", offset_vector, predicted, polled)
    assert polled is not None and 0 <= polled - predicted <= 8, "STATUS.SEQ_STATE does not follow the predicted candidate clock"
    await tb.drain_inputs()
    await tb.wait_records(2, 40_000)

    # Sweep the commit from inside the training block to just past the candidate
    n_fft = airif.fft_size(old)
    offsets = [-4 * n_fft, -2 * n_fft, -n_fft, -64, -8, -4, -3, -2, -1, 0, 1, 4]
    if not FULL:
        offsets = [-2 * n_fft, -64, -2, -1, 0, 2]
    tb.model_unknown("commits land at chosen cycles inside the stream")
    for number, offset in enumerate(offsets):
        first, second = (old, new) if number % 2 == 0 else (new, old)
        await ClockCycles(dut.clk, 2000)
        await hm_regs.write_shadow(tb, second)
        tb.scoreboard.expect(ExpectedBurst(first, burst, alternatives=[second]))
        base = len(tb.arrivals)
        tb.send(stream.re, stream.im)
        while len(tb.arrivals) <= base:
            await RisingEdge(dut.clk)
        candidate = tb.arrivals[base] + period * offset_vector + CANDIDATE_LATENCY
        landed = await hm_regs.commit_at(tb, candidate + offset, lead)
        status = await hm_regs.commit_result(tb)
        assert status == 0, f"legal set rejected with reason {status}"
        await tb.drain_inputs()
        await tb.wait_records(len(tb.decoder.records) + 2, 40_000)
        item = tb.scoreboard.expected[-1]
        tags = sorted({r.header["tag"] for r in item.records})
        tb.log.info("commit ended %+d clocks from the predicted candidate: tag 0x%02x to 0x%02x, burst left under %s",
                    landed - candidate, first["tag"], second["tag"], [hex(t) for t in tags])
        assert len(tags) == 1, f"one burst left under tags {tags}"

        # From 64 clocks before the candidate the detector is armed, so activation must wait
        if offset >= -64:
            assert tags == [first["tag"]], f"commit {offset:+d} clocks from the candidate changed the running burst's set"
    tb.assert_clean()


@cocotb.test()
async def clipping_one_antenna(dut):
    """Full-scale clipping on antenna 1 drops it from combining; the burst still decodes."""
    tb = await bench(dut, seed=10)
    cfg = first_config(num_symbols=6, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=2.0, snr_db=HIGH_SNR_DB, clip_antenna=1)])
    drops = [r.header["ant_drop"] for r in tb.decoder.records]
    tb.log.info("antenna-drop flags %s", drops)
    assert any(drops), "no record reports the clipped antenna as dropped"
    assert tb.scoreboard.bit_errors == 0


@cocotb.test()
async def stalled_antenna(dut):
    """Antenna 2 stops for good before two bursts; the bursts leave whole on the other antennas."""
    tb = await bench(dut, seed=11, watchdog_cycles=400_000)
    cfg = first_config(num_symbols=4, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=0.7, snr_db=HIGH_SNR_DB)])

    # Cut antenna 2 off 100 vectors into the next stream, well before the first burst. It is
    # late from that vector on, so the model substitutes zeros there for the rest of the test.
    silent = 2
    stream = stimulus.burst_stream([cfg] * 2, [channel.Scenario(epsilon=-3.3, snr_db=HIGH_SNR_DB)] * 2, tb.num_antennas, tb.rng)
    stop = 100
    late = {silent: [(tb.stream.vectors + stop, None)]}
    before = len(tb.decoder.records)
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    tb.log.info("antenna %d stops after %d of %d vectors, expecting %d records", silent, stop, stream.length, 2 * cfg["num_symbols"])
    tb.stream.append(stream.re, stream.im)
    if tb.bit_exact and tb.stream.exact:
        options = receiver.Options(num_antennas=tb.num_antennas, substituted=late)
        tb.scoreboard.set_model(tb.stream.evaluate(options), tb.stream)
    for a, source in enumerate(tb.sources[: tb.num_antennas]):
        count = stop if a == silent else stream.length
        source.send_nowait(AxiStreamFrame([channel.pack_sample(r, i) for r, i in zip(stream.re[a][:count], stream.im[a][:count])]))
    await tb.drain_inputs()
    await tb.wait_records(before + 2 * cfg["num_symbols"], 4 * symbol_cycles(cfg, 8) + 20_000)

    later = tb.decoder.records[before:]
    stalled = hm_regs.field(await hm_regs.read(tb, "STATUS"), 24, 4)
    tb.log.info("%d records after the stop, antenna-drop flags %s, ANT_STALLED 0x%x, %d bit errors",
                len(later), [r.header["ant_drop"] for r in later], stalled, tb.scoreboard.bit_errors)
    tb.assert_clean()
    assert later and all(r.header["ant_drop"] for r in later), "a record after the stop does not report the dropped antenna"
    assert stalled == 1 << silent, f"ANT_STALLED reads 0x{stalled:x}"
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors"


async def read_last_burst(tb):
    """LB_START, LB_COARSE, LB_FREQ and the symbol count and cause of LB_RESULT, signed where signed."""
    start = await hm_regs.read(tb, "LB_START")
    coarse = await hm_regs.read(tb, "LB_COARSE")
    freq = await hm_regs.read(tb, "LB_FREQ")
    result = await hm_regs.read(tb, "LB_RESULT")
    return (start, coarse - (1 << 32) if coarse >> 31 else coarse, freq - (1 << 32) if freq >> 31 else freq,
            hm_regs.field(result, 0, 10), hm_regs.field(result, 16, 3))


def model_last_burst(trace):
    """What the last-burst registers show for a closed burst of the model."""
    kept = trace.cfg["num_symbols"] if trace.kept is None else trace.kept
    return (trace.start, trace.acq.coarse_offset, trace.freq, kept, trace.cause or 0)


# Cuts of a training block by a new burst, each case as (det_plateau, N = 128 geometry, cut, seed, latency checked,
# where the cut block locks). The cut is the vector of the cut block's training at which the new burst starts, or
# "repeat" for a block followed at its end by the same burst sent again with the opposite sign. The cut block
# locks on the junction of its two copies ("junction"), on its own start ("start") or not at all ("miss").
TRAINING_CUTS = {
    "32": (32, None, "half", 12, True, "junction"),
    "16": (16, None, "half", 12, True, "junction"),
    "16-n128": (16, "shifted_pilots", "half", 12, True, "junction"),
    "21-half": (21, "reset_pilots", 3 * 128 // 2 + 3, 13, True, "junction"),
    "21-end": (21, "reset_pilots", 2 * 128 - 4, 12, True, "start"),
    "21-miss": (21, "reset_pilots", 2 * 128 - 24, 12, True, "miss"),
    "repeat": (8, "reset_pilots", "repeat", 12, True, None),
}
CUT_GEOMETRIES = {
    None: {},
    "shifted_pilots": dict(fft_log2=7, cp_len=8, occ_half=52, pilot_bin=[-50, -20, 10, 40]),
    "reset_pilots": dict(fft_log2=7, cp_len=8, occ_half=52, pilot_bin=[-43, -15, 14, 42]),
}


def training_cut_stream(tb, cfg, cut):
    """The cut block's burst and the new burst with the samples of both, and the new burst's start."""
    n_fft = airif.fft_size(cfg)
    offsets = [4.2 * n_fft / 512, -9.6 * n_fft / 512]
    first = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=offsets[0], snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng)
    second = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=offsets[1], snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng, gap=0)
    junction = first.bursts[0].start + (n_fft + n_fft // 2 if cut == "half" else cut)
    re = [np.concatenate([a[:junction], b]) for a, b in zip(first.re, second.re)]
    im = [np.concatenate([a[:junction], b]) for a, b in zip(first.im, second.im)]
    return first.bursts[0].burst, second.bursts[0].burst, re, im, junction + second.bursts[0].start


def data_latencies(probe, cfg, start, burst_id):
    """Clocks from the last sample of every data symbol of a burst to its last LLR, None for a missing record."""
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    latencies = []
    for d in range(cfg["num_symbols"]):
        last_sample = probe.vector_clock[start + 2 * n_fft + (d + 3) * (n_fft + cp) - 1]
        end = probe.record_end.get((burst_id, d))
        latencies.append(None if end is None else end - last_sample)
    return latencies


def over_bound(cfg, latencies):
    bound = 2 * (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"] + latency.LATENCY_MARGIN
    return bound, [(d, clocks) for d, clocks in enumerate(latencies) if clocks is None or clocks > bound]


def candidates_in_acquisition(probe):
    """Candidates that came while the one before had neither a fine estimate nor an admission."""
    candidates = probe.events["cand"]
    ends = probe.events["fine"] + probe.events["burst"]
    return [later for earlier, later in zip(candidates, candidates[1:]) if not any(earlier < clock <= later for clock in ends)]


async def repeated_training_block(tb, probe, cfg):
    """A burst's training block, then the whole burst again with the opposite sign.

    The pairs across the junction correlate with the opposite sign, so the
    detector raises a candidate for each of the three apexes, N vectors
    apart. At N = 128 and R = 4 acquisition and fine estimate take 513 clocks
    from the candidate (Data movement section, Latency), one more than the
    512 clocks between the first two candidates, so the second candidate
    meets the first in fine estimation and replaces it. The model finishes
    its fine estimate later than that section states, so it is not used here.
    """
    n_fft = airif.fft_size(cfg)
    tb.model_unknown("the model's fine estimate ends later than the Latency section states, so it replaces other candidates")
    scenario = channel.Scenario(epsilon=3.0, snr_db=HIGH_SNR_DB)
    first = stimulus.burst_stream([cfg], [scenario], tb.num_antennas, tb.rng, lead=2 * n_fft + 600)
    start = first.bursts[0].start
    junction = start + 2 * n_fft
    re = [np.concatenate([a[:junction], np.clip(-a[start:], -2048, 2047)]) for a in first.re]
    im = [np.concatenate([a[:junction], np.clip(-a[start:], -2048, 2047)]) for a in first.im]
    burst = first.bursts[0].burst
    for _ in range(3):
        tb.scoreboard.expect(ExpectedBurst(cfg, burst))
    tb.log.info("training block at vector %d, the same burst with the opposite sign from vector %d", start, junction)
    tb.send(re, im)
    await tb.drain_inputs()
    await tb.wait_records(cfg["num_symbols"], 4 * symbol_cycles(cfg, 10) + 20_000)
    await ClockCycles(tb.dut.clk, 2000)
    tb.log.info("candidates at clocks %s, acquisition results %s, fine estimates %s, admissions %s", probe.events["cand"],
                probe.events["acq"], probe.events["fine"], probe.events["burst"])

    # The records of the last admitted burst are checked whole below, whichever expected burst they were matched to
    tb.assert_clean(allow_missing=True)

    # Check that a candidate met the one before in acquisition or fine estimation
    overlapped = candidates_in_acquisition(probe)
    tb.log.info("candidates that met the one before in acquisition or fine estimation: %s", overlapped)
    assert overlapped, f"candidates at {probe.events['cand']} met no candidate still in acquisition"

    # Check that only the last admitted burst delivers data and every earlier one closes with none valid
    ids = sorted({r.header["burst_id"] for r in tb.decoder.records})
    last = ids[-1]
    delivered = sorted(r.header["symbol"] for r in tb.decoder.records if r.header["burst_id"] == last and not r.header["abort"])
    earlier = [r.header for r in tb.decoder.records if r.header["burst_id"] != last]
    tb.log.info("burst ids %s, burst %d delivers symbols %s, records of earlier bursts %s", ids, last, delivered,
                [(h["burst_id"], h["symbol"], h["abort"], h["none_valid"]) for h in earlier])
    assert delivered == list(range(cfg["num_symbols"])), f"burst {last} delivers symbols {delivered}"
    assert all(h["abort"] and h["none_valid"] for h in earlier), f"an earlier burst left a data record: {earlier}"
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors"

    # Check the counters against the candidates, admissions and cuts
    counters = {name: await hm_regs.read(tb, name) for name in ("CNT_BURSTS", "CNT_MISSING_LOCKS", "CNT_FALSE_ALARMS", "CNT_ABORTS",
                                                                  "CNT_DROPPED_SYMBOLS")}
    tb.log.info("counters %s", counters)
    assert counters["CNT_BURSTS"] == len(ids), f"CNT_BURSTS {counters['CNT_BURSTS']} for burst ids {ids}"
    assert counters["CNT_MISSING_LOCKS"] >= len(overlapped), f"{len(overlapped)} replaced candidates, CNT_MISSING_LOCKS {counters['CNT_MISSING_LOCKS']}"
    assert counters["CNT_ABORTS"] == len(earlier), f"CNT_ABORTS {counters['CNT_ABORTS']} for {len(earlier)} abort records"
    assert counters["CNT_DROPPED_SYMBOLS"] == len(earlier) * cfg["num_symbols"], f"CNT_DROPPED_SYMBOLS {counters['CNT_DROPPED_SYMBOLS']}"
    start_seen = await hm_regs.read(tb, "LB_START")
    assert abs(start_seen - junction) <= 2, f"LB_START {start_seen} for the burst at vector {junction}"

    # Measure the last burst's data symbols
    latencies = data_latencies(probe, cfg, junction, last)
    bound, late = over_bound(cfg, latencies)
    tb.log.info("burst %d: latencies %s, bound %d", last, latencies, bound)
    assert not late, f"data symbols (index, clocks) over the bound {bound}: {late}"


@cocotb.test()
async def training_cut_by_new_burst(dut):
    """A training block cut off by a new burst: the new burst leaves whole under its own id.

    The cut block's own candidate comes near x - 2N for a new burst at x.
    Cut halfway through its second copy, it locks on the junction of the
    two copies, N/2 early, and cut 4 vectors before the end of that copy it
    locks on its own start. Cut 24 vectors before that end, its acquisition
    window misses both centres and it misses lock. The new burst then cuts
    a locked block with none valid. At N = 128 and CP = 8 the new burst
    locks after the cut block's first frames were requested, and every
    data symbol of the new burst must still leave within 2(N + CP)R + 600
    clocks of its last sample. A block followed at its end by the same
    burst with the opposite sign gives a candidate while the sequencer
    still acquires or estimates the one before.
    """
    case = os.environ.get("HM_CUT_CASE", "32")
    plateau, geometry, cut, seed, bounded, outcome = TRAINING_CUTS[case]
    tb = await bench(dut, seed=seed)
    probe = latency.Probe(dut, tb.num_antennas)
    cocotb.start_soon(probe.run())
    cfg = first_config(num_symbols=4, det_plateau=plateau, **CUT_GEOMETRIES[geometry])
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"commit rejected with reason {status}"
    if cut == "repeat":
        await repeated_training_block(tb, probe, cfg)
        return
    cut_burst, new_burst, re, im, new_start = training_cut_stream(tb, cfg, cut)
    tb.log.info("case %s: det_plateau %d, cut %s, new burst at vector %d", case, plateau, cut, new_start)
    tb.send(re, im)

    # Take from the model what becomes of the cut block's candidate, and every candidate that a newer one replaced
    run = tb.stream.run or tb.stream.evaluate()
    assert run is not None, "the model cannot place this stream"
    model = receiver.Receiver(receiver.Options(num_antennas=tb.num_antennas))
    model.run_stream(*tb.stream.samples(), tb.stream.activations)
    replaced = [t for t in model.started if all(t.candidate.time != b.candidate.time for b in run.bursts)]
    replaced_times = {t.candidate.time for t in replaced}
    admitted = [t for t in run.bursts if t.admitted]
    rejected = [t for t in run.bursts if not t.admitted]
    assert admitted and admitted[-1].start == new_start and admitted[-1].kept is None, "the model loses the new burst"
    cut_block = admitted[:-1]
    for trace in run.bursts + replaced:
        tb.log.info("model: candidate at vector %d, coarse start %d, %s, start %s, data symbols kept %s%s",
                    trace.candidate.time, trace.candidate.coarse_start,
                    "locked" if trace.acq.locked else "no lock", trace.start, trace.kept,
                    ", replaced by a newer candidate" if trace.candidate.time in replaced_times else "")
    tb.log.info("model: new burst starts at vector %d, the cut block %s", new_start,
                "is admitted and cut" if cut_block else "is not admitted")

    # Check that the model places the cut block's lock where the Acquisition section puts it for this cut
    cut_start = new_start - (airif.fft_size(cfg) + airif.fft_size(cfg) // 2 if cut == "half" else cut)
    want_start = {"junction": cut_start - airif.fft_size(cfg) // 2, "start": cut_start, "miss": None}[outcome]
    seen_start = cut_block[0].start if cut_block else None
    tb.log.info("model: cut block at vector %d locks at %s, this case needs %s", cut_start, seen_start, want_start)
    assert len(cut_block) <= 1 and seen_start == want_start, f"the model locks the cut block at {seen_start}, not {want_start}"
    tb.scoreboard.expect(ExpectedBurst(cfg, cut_burst, locks=bool(cut_block)))
    tb.scoreboard.expect(ExpectedBurst(cfg, new_burst))

    # Read the cut block's last-burst registers after its abort record, before the new burst closes
    if cut_block:
        await tb.wait_records(1, 4 * symbol_cycles(cfg, 10) + 20_000)
        seen, want = await read_last_burst(tb), model_last_burst(cut_block[0])
        tb.log.info("cut block: start, coarse, frequency word, symbols, cause %s, model %s", seen, want)
        assert seen == want, f"last-burst registers of the cut block {seen}, model {want}"
    await tb.drain_inputs()
    await tb.wait_records(len(run.records), 4 * symbol_cycles(cfg, 10) + 20_000)
    tb.log.info("candidates at clocks %s, acquisition results %s, fine estimates %s, admissions %s", probe.events["cand"],
                probe.events["acq"], probe.events["fine"], probe.events["burst"])
    tb.assert_clean()

    # Check that the cut block leaves no data record
    cut_ids = {t.burst_id for t in cut_block}
    leaked = [r.header for r in tb.decoder.records if r.header["burst_id"] in cut_ids and not r.header["none_valid"]]
    assert not leaked, f"the cut block left records other than its abort record: {leaked}"

    # Compare the last-burst registers and the counters with the model
    seen, want = await read_last_burst(tb), model_last_burst(admitted[-1])
    tb.log.info("new burst: start, coarse, frequency word, symbols, cause %s, model %s", seen, want)
    assert seen == want, f"last-burst registers of the new burst {seen}, model {want}"
    expected = {
        "CNT_BURSTS": len(admitted),
        "CNT_MISSING_LOCKS": len(rejected) + len(replaced),
        "CNT_FALSE_ALARMS": len(run.false_alarms),
        "CNT_ABORTS": len(cut_block),
        "CNT_DROPPED_SYMBOLS": sum(t.cfg["num_symbols"] - t.kept for t in cut_block),
    }
    counters = {name: await hm_regs.read(tb, name) for name in expected}
    tb.log.info("counters %s, model %s", counters, expected)
    assert counters == expected, f"counters {counters}, model {expected}"

    # Check that each replaced candidate met the next one before its fine estimate
    overlapped = candidates_in_acquisition(probe)
    assert len(overlapped) >= len(replaced), f"candidates at {probe.events['cand']} met no candidate still in acquisition"

    # Measure every data symbol of the new burst from its last sample to its last LLR
    new_id = admitted[-1].burst_id
    latencies = data_latencies(probe, cfg, new_start, new_id)
    bound, late = over_bound(cfg, latencies)
    training_end = probe.vector_clock[new_start + 2 * airif.fft_size(cfg) - 1]
    first_request = probe.after("request", training_end)
    tb.log.info("new burst %d: first request %s clocks after its last training sample, latencies %s, bound %d", new_id,
                None if first_request is None else first_request - training_end, latencies, bound)
    if bounded:
        assert not late, f"data symbols of the new burst (index, clocks) over the bound {bound}: {late}"
    elif late:
        tb.log.warning("data symbols (index, clocks) over the bound %d, not checked in this case: %s", bound, late)


# Acquisition targets


def resolution_note(count):
    """Upper 95% bound on a failure rate when none of `count` trials failed."""
    return f"{count} bursts resolve a failure rate down to about {300.0 / count:.1f}%"


# Bursts of an acquisition run whose start and frequency word are compared with the model
MODEL_BURSTS = 10 if FULL else 3


def check_front_end(tb, stats):
    """Compare LB_START, LB_COARSE and LB_FREQ with the model's last admitted burst."""
    run = tb.stream.run
    admitted = [t for t in run.bursts if t.admitted] if run is not None else []
    if not admitted:
        if stats["locked"]:
            tb.scoreboard.error("a burst was admitted that the model rejects")
        return
    trace = admitted[-1]
    seen = (stats["start"], stats["coarse"], stats["freq"])
    want = (trace.start, trace.acq.coarse_offset, trace.freq)
    tb.log.info("front end: start, coarse, frequency word %s, model %s", seen, want)
    for name, got, model in zip(("start", "coarse offset", "frequency word"), seen, want):
        if got != model:
            tb.front_end_errors.append(f"burst {trace.burst_id}: {name} {got}, model {model}")
            tb.scoreboard.error(tb.front_end_errors[-1])


def report_front_end(tb):
    """Report the front-end comparison of an acquisition run and fail on a difference."""
    tb.log.info("front end equal to the model in %d of %d bursts", tb.model_bursts - len(tb.front_end_errors), tb.model_bursts)
    for text in tb.front_end_errors:
        tb.log.warning("front end: %s", text)
    assert not tb.front_end_errors, f"front end differs from the model: {tb.front_end_errors[0]}"


def model_coarse_error(cfg, stream, num_antennas):
    """Coarse-start error of the model's detector on one burst stream alone, None without a candidate.

    The stream is led by 2N zero vectors, because the detector is blind for
    2N vectors after reset.
    """
    lead = 2 * airif.fft_size(cfg)
    re = [np.concatenate([np.zeros(lead, dtype=np.int64), r]) for r in stream.re]
    im = [np.concatenate([np.zeros(lead, dtype=np.int64), i]) for i in stream.im]
    options = receiver.Options(num_antennas=num_antennas)
    traces = receiver.Receiver(options).front_end(re, im, [(0, cfg)])[0]
    if not traces:
        return None
    return traces[0].candidate.coarse_start - (stream.bursts[0].start + lead)


async def acquisition_run(tb, cfg, offsets, snr_db, model_bursts=MODEL_BURSTS):
    """Send one burst per offset and return the per-burst statistics read after each."""
    results = []
    before = len(tb.decoder.records)
    tb.front_end_errors = []
    tb.model_bursts = min(model_bursts, len(offsets))
    for number, epsilon in enumerate(offsets):
        if number == model_bursts:
            tb.model_unknown(f"the model follows the first {model_bursts} bursts of an acquisition run")
        # Lead the first burst by 2N more vectors, because the activation left the detector blind
        gap = 400 + (2 * airif.fft_size(cfg) if number == 0 else 0)
        stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=snr_db)], tb.num_antennas, tb.rng, gap=gap, tail=200)
        coarse_error = model_coarse_error(cfg, stream, tb.num_antennas)
        item = ExpectedBurst(cfg, stream.bursts[0].burst)
        tb.scoreboard.expect(item)
        tb.send(stream.re, stream.im)

        # Read the last-burst registers once the burst has closed
        await tb.drain_inputs()
        stats = await hm_regs.read_burst_stats(tb)
        stats["true_start"] = stream.bursts[0].start + tb.stream.vectors - stream.length
        stats["epsilon"] = epsilon
        stats["coarse_error"] = coarse_error
        item.locks = stats["locked"]
        if tb.stream.exact and tb.bit_exact:
            check_front_end(tb, stats)
        results.append(stats)
        timing = stats["start"] - stats["true_start"] if stats["locked"] else None
        tb.log.info("burst %3d of %d: offset %+8.3f, locked %d, timing error %s, model coarse-start error %s",
                    number, len(offsets), epsilon, stats["locked"], timing, coarse_error)
    await tb.wait_records(before + sum(1 for r in results if r["locked"]), 4 * symbol_cycles(cfg, 4) + 20_000)
    return results


@cocotb.test()
async def target1_acquisition(dut):
    """Target 1: at most 1% missing lock and timing within two samples in 99%, N = 512 at 10 dB."""
    tb = await bench(dut, seed=21, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    count = 200 if FULL else 12
    offsets = [stimulus.random_offset(cfg, tb.rng, guaranteed=False) for _ in range(count)]
    results = await acquisition_run(tb, cfg, offsets, 10.0)
    missing = sum(1 for r in results if not r["locked"])
    timing = [r["start"] - r["true_start"] for r in results if r["locked"]]
    # LB_COARSE holds the grid offset, so the coarse start comes from the model's detector on each burst
    coarse = [r["coarse_error"] for r in results if r["coarse_error"] is not None]
    within = sum(1 for t in timing if abs(t) <= 2)
    window = cfg["acq_window"] // 2 - 1
    outside = sum(1 for c in coarse if abs(c) > window)
    tb.log.info("target 1: %d bursts, %d missing lock, %d of %d timed within 2 samples", count, missing, within, len(timing))
    if coarse:
        histogram = {int(v): int(n) for v, n in zip(*np.unique(coarse, return_counts=True))}
        tb.log.info("model coarse-start errors over %d bursts %s, %d outside the window of +-%d", len(coarse), histogram, outside, window)
    tb.log.info(resolution_note(count))
    assert len(coarse) == count, f"the model's detector missed {count - len(coarse)} bursts"
    assert outside <= 0.001 * count, f"{outside} coarse starts outside the window"
    assert missing <= 0.01 * count, f"{missing} missing locks in {count} bursts"
    assert within >= 0.99 * len(timing), f"only {within} of {len(timing)} bursts timed within two samples"
    report_front_end(tb)


@cocotb.test()
async def target2_fine_offset(dut):
    """Target 2: fine-offset MSE within 2 dB of the Cramer-Rao bound at 20 dB SNR in AWGN."""
    tb = await bench(dut, seed=22, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    count = 600 if FULL else 24
    offsets = [stimulus.random_offset(cfg, tb.rng) for _ in range(count)]
    results = await acquisition_run(tb, cfg, offsets, 20.0)
    n_fft = airif.fft_size(cfg)
    errors = np.array([r["freq"] * n_fft / 2.0**32 - r["epsilon"] for r in results if r["locked"]])
    mse = float(np.mean(errors**2))
    bound = reference.crb(n_fft, 20.0, len(airif.antennas(cfg)))
    excess = 10 * np.log10(mse / bound)
    spread = 1.96 * 4.34 * np.sqrt(2.0 / len(errors))
    tb.log.info("target 2: %d bursts, MSE %.3e, CRB %.3e, %.2f dB above (95%% interval +-%.2f dB)", len(errors), mse, bound, excess, spread)
    assert excess <= 2.0, f"fine-offset MSE {excess:.2f} dB above the bound"
    report_front_end(tb)


@cocotb.test()
async def corner_offsets(dut):
    """Offsets midway between grid points and at the guaranteed edge N/4 - 0.5 lock with the right sign."""
    tb = await bench(dut, seed=23, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    quarter = airif.fft_size(cfg) / 4
    offsets = [0.25, -0.25, 17.25, -63.75, quarter - 0.5, -quarter + 0.5]
    results = await acquisition_run(tb, cfg, offsets, 20.0, model_bursts=len(offsets))
    for r in results:
        estimate = r["freq"] * airif.fft_size(cfg) / 2.0**32
        tb.log.info("offset %+8.3f: locked %d, estimate %+8.3f", r["epsilon"], r["locked"], estimate)
        assert r["locked"], f"offset {r['epsilon']} missed lock"
        assert abs(estimate - r["epsilon"]) < 0.1, f"offset {r['epsilon']} estimated as {estimate}"
    report_front_end(tb)
