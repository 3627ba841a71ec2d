"""Top-level cocotb tests of hm_top."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import hm_regs
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus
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


async def send_and_check(tb, cfgs, scenarios, gap=600, allow_missing=False):
    """Send the bursts, wait for every record and check them."""
    stream = stimulus.burst_stream(cfgs, scenarios, tb.num_antennas, tb.rng, gap=gap)
    records = 0
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(placed.burst.cfg, placed.burst))
        records += placed.burst.cfg["num_symbols"]
    tb.log.info("sending %d bursts, %d vectors, expecting %d records", len(cfgs), stream.length, records)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    budget = 4 * symbol_cycles(cfgs[-1], 8) + 20_000
    got = await tb.wait_records(records, budget)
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
    per_mod = 6 if FULL else 2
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
    await send_and_check(tb, [cfg] * count, scenarios, gap=cfg["cp_len"])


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
        scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB) for _ in range(2)]
        await send_and_check(tb, [cfg] * 2, scenarios)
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

    # Pulse rst_n alone; the sources drop their pending samples
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for src in tb.sources:
        src.clear()
    await ClockCycles(dut.clk, 8)
    assert not int(dut.m_llr_tvalid.value), "m_llr_tvalid high during rst_n"
    again = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=-21.2, snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng, gap=0)

    # The configuration returns to its default after rst_n, and the model restarts with it
    cfg_after = hm_regs.default_config(BUILD)
    old_scoreboard = tb.scoreboard
    tb.scoreboard = type(tb.scoreboard)(tb.log)
    tb.scoreboard.expect(ExpectedBurst(cfg_after, again.bursts[0].burst))
    tb.reset_model(cfg_after)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    tb.send(again.re, again.im)
    ident = await hm_regs.read(tb, "ID")
    tb.log.info("ID after release reads 0x%08x", ident)
    assert ident == hm_regs.ID_VALUE, f"ID register reads 0x{ident:08x} after rst_n"
    tb.log.info("%d records compared with the model before rst_n", old_scoreboard.model_checked)
    await tb.drain_inputs()
    await tb.wait_records(records_before + cfg_after["num_symbols"], 4 * symbol_cycles(cfg_after, 10) + 20_000)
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


@cocotb.test()
async def commit_one_cycle_before_burst(dut):
    """Commits swept across a training block, down to one cycle before the candidate, never mix sets."""
    tb = await bench(dut, seed=9)
    tb.set_pacing(4)
    old = first_config(tag=0x10, modulation=airif.QPSK, num_symbols=2)
    new = first_config(tag=0x11, modulation=airif.QPSK, num_symbols=2, smooth_span=5)
    stream = stimulus.burst_stream([old], [channel.Scenario(epsilon=5.5, snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng)
    burst = stream.bursts[0].burst
    limit = 4 * stream.length

    # Find the candidate cycle on a first pass with the old set
    await hm_regs.configure(tb, old)
    await ClockCycles(dut.clk, 2)
    tb.send(stream.re, stream.im)
    candidate = await hm_regs.sequencer_busy_at(tb, limit)
    assert candidate is not None, "no candidate on the first pass"
    tb.log.info("candidate seen %d clocks after the stream starts", candidate)
    await tb.drain_inputs()
    await ClockCycles(dut.clk, 20_000)

    # Sweep the commit from inside the training block to just past the candidate
    n_fft = airif.fft_size(old)
    offsets = [-4 * n_fft, -2 * n_fft, -n_fft, -64, -8, -4, -3, -2, -1, 0, 1, 4]
    if not FULL:
        offsets = [-2 * n_fft, -8, -2, -1, 0, 2]
    for number, offset in enumerate(offsets):
        first, second = (old, new) if number % 2 == 0 else (new, old)
        tb.log.info("commit %+d clocks from the candidate, tag 0x%02x to 0x%02x", offset, first["tag"], second["tag"])
        await hm_regs.write_shadow(tb, second)
        tb.scoreboard.expect(ExpectedBurst(first, burst, alternatives=[second]))
        await ClockCycles(dut.clk, 2)
        tb.send(stream.re, stream.im)
        await hm_regs.commit_after(tb, max(candidate + offset, 1))
        status = await hm_regs.commit_result(tb)
        assert status == 0, f"legal set rejected with reason {status}"
        await tb.drain_inputs()
        await tb.wait_records(len(tb.decoder.records) + 2, 40_000)
        item = tb.scoreboard.expected[-1]
        tags = {r.header["tag"] for r in item.records}
        tb.log.info("burst left under tags %s", sorted(tags))
        assert len(tags) == 1, f"one burst left under tags {sorted(tags)}"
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
    """Antenna 2 stops for good after a burst; later bursts on the others are still received."""
    tb = await bench(dut, seed=11, watchdog_cycles=400_000)
    cfg = first_config(num_symbols=4, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    await send_and_check(tb, [cfg], [channel.Scenario(epsilon=0.7, snr_db=HIGH_SNR_DB)])
    tb.log.info("stopping antenna 2")
    tb.model_unknown("the model does not place stall substitution")
    tb.set_pacing(4, stall_every=1, stall_cycles=10**9, antenna=2)
    await send_and_check(tb, [cfg] * 2, [channel.Scenario(epsilon=-3.3, snr_db=HIGH_SNR_DB)] * 2, allow_missing=True)
    later = [r for r in tb.decoder.records if r.header["burst_id"] > 0]
    assert later, "no record after antenna 2 stopped"


@cocotb.test()
async def training_cut_by_new_burst(dut):
    """A training block cut off by a new burst: the new burst leaves whole under its own id."""
    tb = await bench(dut, seed=12)
    cfg = first_config(num_symbols=4)
    await hm_regs.configure(tb, cfg)
    n_fft = airif.fft_size(cfg)
    first = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=4.2, snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng)
    second = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=-9.6, snr_db=HIGH_SNR_DB)], tb.num_antennas, tb.rng, gap=0)
    cut = first.bursts[0].start + n_fft + n_fft // 2
    re = [np.concatenate([a[:cut], b]) for a, b in zip(first.re, second.re)]
    im = [np.concatenate([a[:cut], b]) for a, b in zip(first.im, second.im)]
    tb.scoreboard.expect(ExpectedBurst(cfg, first.bursts[0].burst, locks=False))
    tb.scoreboard.expect(ExpectedBurst(cfg, second.bursts[0].burst))
    tb.send(re, im)
    await tb.drain_inputs()
    await tb.wait_records(cfg["num_symbols"], 4 * symbol_cycles(cfg, 10) + 20_000)
    tb.assert_clean()


# Acquisition targets


def resolution_note(count):
    """Upper 95% bound on a failure rate when none of `count` trials failed."""
    return f"{count} bursts resolve a failure rate down to about {300.0 / count:.1f}%"


# Bursts of an acquisition run whose start and frequency word are compared with the model
MODEL_BURSTS = 10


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
            tb.scoreboard.error(f"burst {trace.burst_id}: {name} {got}, model {model}")


async def acquisition_run(tb, cfg, offsets, snr_db):
    """Send one burst per offset and return the per-burst statistics read after each."""
    results = []
    for number, epsilon in enumerate(offsets):
        if number == MODEL_BURSTS:
            tb.model_unknown(f"the model follows the first {MODEL_BURSTS} bursts of an acquisition run")
        stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=snr_db)], tb.num_antennas, tb.rng, gap=400, tail=200)
        tb.send(stream.re, stream.im)
        await tb.drain_inputs()
        await ClockCycles(tb.dut.clk, 4 * airif.fft_size(cfg) + 2000)
        stats = await hm_regs.read_burst_stats(tb)
        stats["true_start"] = stream.bursts[0].start + tb.stream.vectors - stream.length
        stats["epsilon"] = epsilon
        if tb.stream.exact and tb.bit_exact:
            check_front_end(tb, stats)
            candidates = [t.candidate.coarse_start for t in tb.stream.run.bursts]
            stats["model_coarse_start"] = candidates[-1] if candidates else None
        results.append(stats)
        if number % 10 == 0:
            tb.log.info("burst %d of %d", number, len(offsets))
    return results


@cocotb.test()
async def target1_acquisition(dut):
    """Target 1: at most 1% missing lock and timing within two samples in 99%, N = 512 at 10 dB."""
    tb = await bench(dut, seed=21, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    count = 200 if FULL else 30
    offsets = [stimulus.random_offset(cfg, tb.rng, guaranteed=False) for _ in range(count)]
    results = await acquisition_run(tb, cfg, offsets, 10.0)
    missing = sum(1 for r in results if not r["locked"])
    timing = [r["start"] - r["true_start"] for r in results if r["locked"]]
    # LB_COARSE holds the grid offset, so the coarse start comes from the model's detector
    coarse = [r["model_coarse_start"] - r["true_start"] for r in results if r.get("model_coarse_start") is not None]
    within = sum(1 for t in timing if abs(t) <= 2)
    window = cfg["acq_window"] // 2 - 1
    outside = sum(1 for c in coarse if abs(c) > window)
    tb.log.info("target 1: %d bursts, %d missing lock, %d of %d timed within 2 samples", count, missing, within, len(timing))
    if coarse:
        tb.log.info("model coarse-start errors over %d bursts: min %d max %d, %d outside the window of +-%d", len(coarse), min(coarse), max(coarse), outside, window)
    tb.log.info(resolution_note(count))
    assert missing <= 0.01 * count, f"{missing} missing locks in {count} bursts"
    assert within >= 0.99 * len(timing), f"only {within} of {len(timing)} bursts timed within two samples"


@cocotb.test()
async def target2_fine_offset(dut):
    """Target 2: fine-offset MSE within 2 dB of the Cramer-Rao bound at 20 dB SNR in AWGN."""
    tb = await bench(dut, seed=22, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    count = 600 if FULL else 40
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


@cocotb.test()
async def corner_offsets(dut):
    """Offsets midway between grid points and at the guaranteed edge N/4 - 0.5 lock with the right sign."""
    tb = await bench(dut, seed=23, watchdog_cycles=10**7)
    tb.idle_allowed = True
    cfg = first_config(num_symbols=1, modulation=airif.QPSK)
    await hm_regs.configure(tb, cfg)
    quarter = airif.fft_size(cfg) / 4
    offsets = [0.25, -0.25, 17.25, -63.75, quarter - 0.5, -quarter + 0.5]
    results = await acquisition_run(tb, cfg, offsets, 20.0)
    for r in results:
        estimate = r["freq"] * airif.fft_size(cfg) / 2.0**32
        tb.log.info("offset %+8.3f: locked %d, estimate %+8.3f", r["epsilon"], r["locked"], estimate)
        assert r["locked"], f"offset {r['epsilon']} missed lock"
        assert abs(estimate - r["epsilon"]) < 0.1, f"offset {r['epsilon']} estimated as {estimate}"
