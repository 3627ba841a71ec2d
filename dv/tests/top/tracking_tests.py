"""Top-level tests of FFT sizes, latency at full load and pilot tracking."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, receiver, stimulus
from hm_model import float as reference
from hm_monitors import DerotatorMonitor, check_update_periods, equalized_points, track_taps

BUILD = int(os.environ.get("HM_BUILD", "0"))
FULL = os.environ.get("HM_FULL") == "1"
HIGH_SNR_DB = 30.0
LATENCY_MARGIN = 600

# Data symbols from the end of an estimation period to the frame its update lands on
LANDING_SYMBOLS = 3


def env_int(name, default):
    return int(os.environ.get(name, default))


def sized_config(fft_log2, cp_len, **fields):
    """Configuration for any FFT size: 80% of the band occupied, pilot pairs spread evenly across it."""
    n_fft = 1 << fft_log2
    half = int(0.4 * n_fft)
    pairs = fields.pop("pairs", 8 if n_fft >= 512 else 4)
    step = 2 * half / pairs
    bins = [int(round(-half + (i + 0.5) * step)) for i in range(pairs)]
    bins = [k - 2 if k in (-1, 0) else k for k in bins]
    fields.setdefault("ant_mask", 0xF if BUILD == 0 else 0x3)
    fields.setdefault("pilot_bin", bins)
    fields.setdefault("det_plateau", min(32, n_fft // 16))
    cfg = airif.make_config(fft_log2=fft_log2, cp_len=cp_len, occ_half=half, **fields)
    problem = airif.check_pilot_map(cfg)
    assert problem is None, f"pilot map {cfg['pilot_bin']}: {problem}"
    return cfg


def lead_vectors(cfg):
    """Noise ahead of the first burst, past the detector's blind time after reset."""
    return 2 * airif.fft_size(cfg) + 600


def symbol_period(cfg):
    return (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"]


async def bench(dut, seed, records=False, ports=False, watchdog_cycles=200_000):
    """Testbench with the derotator monitor and the stream taps running."""
    tb = Testbench(dut, build=BUILD, seed=seed, watchdog_cycles=watchdog_cycles)
    await tb.start()

    # Follow the open-loop tracker while hm_top lacks the window-shift wires of the closed loop
    tb.track_loop = hasattr(dut.u_top, "window_shift_valid")
    options = receiver.Options(num_antennas=tb.num_antennas, track_loop=tb.track_loop)
    evaluate = tb.stream.evaluate
    tb.stream.evaluate = lambda: evaluate(options)
    tb.log.info("model with the residual-offset loop %s", "closed" if tb.track_loop else "open, as hm_top has no window-shift wires")
    tb.nco = DerotatorMonitor(dut, tb.log)
    tb.taps = track_taps(dut, records=records)
    if ports:
        tb.taps.watch_ports(tb.num_antennas)
    if os.environ.get("HM_MONITORS", "1") == "1":
        cocotb.start_soon(tb.nco.run())
        cocotb.start_soon(tb.taps.run())
    cocotb.start_soon(report_progress(tb))
    return tb


async def report_progress(tb, every=500_000):
    """Log the records received so far, because the long runs take many minutes."""
    clocks = 0
    while True:
        await ClockCycles(tb.dut.clk, every)
        clocks += every
        tb.log.info("clock %d: %d records received", clocks, len(tb.decoder.records))


async def configure(tb, cfg):
    """Commit `cfg`; a set applied before any sample replaces the earlier ones in the model's list."""
    status = await hm_regs.configure(tb, cfg)
    if status == 0 and tb.stream.vectors == 0:
        tb.stream.activations = tb.stream.activations[-1:]
    return status


def require_loop(tb):
    """Fail at once when the closed loop is not wired, rather than after a long run."""
    assert tb.track_loop, "hm_top has no window-shift wires, so the residual-offset loop and the window shift cannot be tested"


def check_monitors(tb, bursts):
    """Phase continuity at every frame, and one update per estimation period of every burst."""
    tb.log.info("derotator: %s", tb.nco.summary())
    errors = list(tb.nco.errors)
    updates, corrections = tb.taps.seen["upd"], tb.taps.seen["corr"]
    for burst_id, cfg in bursts:
        if not updates:
            continue
        errors += check_update_periods(updates, corrections, burst_id, cfg["track_period"], cfg["num_symbols"])
    if not updates:
        tb.log.info("no frequency update was sent")
    assert not errors, f"{len(errors)} monitor errors, first: {errors[0]}"


async def send_bursts(tb, cfg, scenarios, gap=600):
    """Send bursts of one configuration and check every record bit-exactly against the model."""
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=lead_vectors(cfg), lead=lead_vectors(cfg))
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    count = cfg["num_symbols"] * len(scenarios)
    tb.log.info("sending %d bursts of N=%d CP=%d S=%d, %d vectors", len(scenarios), airif.fft_size(cfg), cfg["cp_len"], cfg["num_symbols"], stream.length)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    got = await tb.wait_records(count, 4 * symbol_period(cfg) * 12 + 40_000)
    await ClockCycles(tb.dut.clk, 100)
    tb.log.info("received %d of %d records, %d compared with the model, %d bit errors", got, count, tb.scoreboard.model_checked, tb.scoreboard.bit_errors)
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    return stream


@cocotb.test()
async def fft_size(dut):
    """One burst at the FFT size and prefix of HM_FFT_LOG2 and HM_CP, every record bit-exact with the model."""
    fft_log2 = env_int("HM_FFT_LOG2", 9)
    cp_len = env_int("HM_CP", 32)
    symbols = env_int("HM_SYMBOLS", 4)
    tb = await bench(dut, seed=100 + 8 * fft_log2 + (cp_len > (1 << fft_log2) // 16))
    cfg = sized_config(fft_log2, cp_len, num_symbols=symbols, modulation=airif.QAM16, tag=fft_log2)
    status = await configure(tb, cfg)
    assert status == 0, f"N={1 << fft_log2} CP={cp_len} rejected with reason {status}"
    # Keep to AWGN, because the four-tap channel can drop the lock metric under its threshold
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB)
    await send_bursts(tb, cfg, [scenario, scenario])
    check_monitors(tb, [(0, cfg), (1, cfg)])


@cocotb.test()
async def full_load_latency_2048(dut):
    """N = 2048, CP = 128, W = 16, four antennas at R = 4: every data symbol's last LLR within 2T + 600 clocks."""
    symbols = env_int("HM_SYMBOLS", 30)
    tb = await bench(dut, seed=61, ports=True, watchdog_cycles=400_000)
    cfg = sized_config(11, 128, num_symbols=symbols, modulation=airif.QPSK, acq_window=16, tag=0x21)
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    stream = await send_bursts(tb, cfg, [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB)])
    check_monitors(tb, [(0, cfg)])

    # Measure every data symbol from its last useful sample
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    period = symbol_period(cfg)
    bound = 2 * period + LATENCY_MARGIN
    start = stream.bursts[0].start
    clocks = tb.taps.vector_clock
    worst, failures = 0, []
    tb.log.info("symbol  latency  bound %d", bound)
    for d in range(symbols):
        last_sample = clocks[start + 2 * n_fft + (d + 3) * (n_fft + cp) - 1]
        latency = tb.taps.record_end[(0, d)] - last_sample
        worst = max(worst, latency)
        tb.log.info("%6d  %7d", d, latency)
        if latency > bound:
            failures.append(f"symbol {d}: {latency} clocks, bound {bound}")
    tb.log.info("R1 latency at N=2048 CP=128: worst %d clocks over %d symbols, bound %d", worst, symbols, bound)
    assert not failures, f"{len(failures)} of {symbols} symbols late, first: {failures[0]}"


# Tracking under target 3's conditions

TARGET3_SNR_DB = 30.0
TARGET3_DRIFT = 0.02
TARGET3_PHASE_NOISE_DB = -30.0
TARGET3_BOUND_DB = 0.5


def tracking_config(fft_log2, **fields):
    """64-QAM, 60 data symbols, a prefix of N/4 and M = 4, successive mode."""
    n_fft = 1 << fft_log2
    fields.setdefault("num_symbols", 60)
    fields.setdefault("modulation", airif.QAM64)
    fields.setdefault("track_period", 4)
    fields.setdefault("block_mode", 0)
    return sized_config(fft_log2, n_fft // 4, **fields)


def float_receiver(tb, cfg, stream, burst_id):
    """Float64 receiver of the specification's algorithms on the same ADC codes.

    It starts from the burst start and frequency word that the design acquired
    (CES1's descriptor at hm_nco), so both track from the same initial error.
    """
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    word, first_time = tb.nco.words[(0, burst_id, 0, 0)]
    start = first_time - 2 * n_fft - cp + 4
    rx = [(np.asarray(stream.re[a], dtype=float) + 1j * np.asarray(stream.im[a], dtype=float)) / 2048.0 for a in range(tb.num_antennas)]
    rx = [rx[a] for a in airif.antennas(cfg)]
    model = reference.Receiver(cfg, landing=LANDING_SYMBOLS, spec=True)
    return model.run(rx, start=start, epsilon=word / 2**32 * n_fft)


def evm_parts(points, sent):
    error = float(np.sum(np.abs(points - sent) ** 2))
    return error, float(np.sum(np.abs(sent) ** 2))


async def tracking_run(tb, cfg, scenarios):
    """Send the bursts, compare every record with the model and wait for them.

    Returns (burst id, placed burst) of every burst that the model admits.
    A burst can miss lock in the four-tap channel, and the model says which.
    """
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=lead_vectors(cfg), lead=lead_vectors(cfg))
    items = [ExpectedBurst(cfg, placed.burst) for placed in stream.bursts]
    for item in items:
        tb.scoreboard.expect(item)
    tb.log.info("sending %d bursts of N=%d CP=%d S=%d M=%d, %d vectors", len(scenarios), airif.fft_size(cfg), cfg["cp_len"], cfg["num_symbols"], cfg["track_period"], stream.length)
    tb.send(stream.re, stream.im)

    # Match the model's admitted bursts to the sent ones by their start
    admitted = [t for t in tb.stream.run.bursts if t.admitted] if tb.stream.run else []
    locked = []
    for number, (item, placed) in enumerate(zip(items, stream.bursts)):
        trace = next((t for t in admitted if abs(t.start - placed.start) <= cfg["acq_window"]), None)
        item.locks = trace is not None or not admitted
        if trace is not None:
            locked.append((trace.burst_id, placed))
        elif admitted:
            tb.log.info("burst %d misses lock in the model, so it is left out", number)
    assert locked, "no burst locked"
    count = cfg["num_symbols"] * len(locked)
    await tb.drain_inputs()
    got = await tb.wait_records(count, 4 * symbol_period(cfg) * 12 + 40_000)
    await ClockCycles(tb.dut.clk, 100)
    tb.log.info("received %d of %d records, %d compared with the model, %d bit errors in %d bits", got, count, tb.scoreboard.model_checked, tb.scoreboard.bit_errors, tb.scoreboard.bits)
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    return stream, locked


@cocotb.test()
async def target3_evm(dut):
    """Post-equalization EVM of hm_eq's records within 0.5 dB of the float64 model at target 3's conditions."""
    fft_log2 = env_int("HM_FFT_LOG2", 9)
    bursts = env_int("HM_BURSTS", 1)
    tb = await bench(dut, seed=300 + fft_log2, records=True, watchdog_cycles=400_000)
    require_loop(tb)
    cfg = tracking_config(fft_log2, tag=0x30 + fft_log2)
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    scenarios = [
        channel.Scenario(
            epsilon=stimulus.random_offset(cfg, tb.rng),
            snr_db=TARGET3_SNR_DB,
            multipath=True,
            drift=TARGET3_DRIFT,
            phase_noise_db=TARGET3_PHASE_NOISE_DB,
        )
        for _ in range(bursts)
    ]
    stream, locked = await tracking_run(tb, cfg, scenarios)
    check_monitors(tb, [(burst_id, cfg) for burst_id, _ in locked])

    # Compare the EVM of the records with the float model's, burst by burst and in total
    rtl = equalized_points(tb.taps)
    totals = np.zeros(4)
    for number, placed in locked:
        result = float_receiver(tb, cfg, stream, number)
        parts = np.zeros(4)
        early = np.zeros(2)
        late = np.zeros(2)
        for d, sym in enumerate(result.symbols):
            sent = placed.burst.points[d]
            mine = evm_parts(rtl[(number, d)], sent)
            ideal = evm_parts(sym.points, sent)
            parts += (*mine, *ideal)
            if d < 8:
                early += (mine[0], ideal[0])
            elif d >= len(result.symbols) - 8:
                late += (mine[0], ideal[0])
        totals += parts
        tb.log.info(
            "burst %d: offset %+.3f, RTL EVM %.2f dB, float %.2f dB (first 8 symbols %+.2f dB apart, last 8 %+.2f dB)",
            number, placed.scenario.epsilon, 10 * np.log10(parts[0] / parts[1]), 10 * np.log10(parts[2] / parts[3]),
            10 * np.log10(early[0] / early[1]), 10 * np.log10(late[0] / late[1]),
        )
    rtl_db = 10 * np.log10(totals[0] / totals[1])
    float_db = 10 * np.log10(totals[2] / totals[3])
    tb.log.info("target 3 at N=%d over %d of %d bursts: RTL EVM %.2f dB, float64 model %.2f dB, difference %+.2f dB, bound %.1f dB", airif.fft_size(cfg), len(locked), bursts, rtl_db, float_db, rtl_db - float_db, TARGET3_BOUND_DB)
    assert abs(rtl_db - float_db) <= TARGET3_BOUND_DB, f"EVM {rtl_db:.2f} dB against the float model's {float_db:.2f} dB"


@cocotb.test()
async def combined_snr(dut):
    """Record-header SNR at 2% residual offset, N = 128, 30 dB and unequal antenna gains, against ideal MRC."""
    tb = await bench(dut, seed=81)
    cfg = tracking_config(7, tag=0x38)
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    gains = [0.0, -3.0, -6.0, 2.0][: tb.num_antennas]
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB, multipath=True, drift=TARGET3_DRIFT, gains_db=gains)
    stream, locked = await tracking_run(tb, cfg, [scenario])
    check_monitors(tb, [(0, cfg)])

    # Take the ideal combined SNR at the pilots as the harmonic mean of the float model's MRC gain there
    result = float_receiver(tb, cfg, stream, locked[0][0])
    index = np.concatenate([tracking_pilot_index(cfg, 0), tracking_pilot_index(cfg, 1)])
    ideal_db = 10 * np.log10(len(index) / np.sum(1.0 / result.weight[index]))
    codes = [r.header["snr"] for r in tb.decoder.records if not r.header["abort"]]
    half = len(codes) // 2
    measured_db = 0.25 * float(np.mean(codes[half:]))
    tb.log.info("R8: header SNR over symbols %d to %d %.2f dB (first half %.2f dB), ideal MRC at the pilots %.2f dB, error %+.2f dB",
                half, len(codes) - 1, measured_db, 0.25 * float(np.mean(codes[:half])), ideal_db, measured_db - ideal_db)
    assert abs(measured_db - ideal_db) <= 0.5, f"header SNR {measured_db:.2f} dB, ideal {ideal_db:.2f} dB"


def tracking_pilot_index(cfg, side):
    """Positions in the occupied band of the lower (side 0) or upper (side 1) pilot subcarriers."""
    index = {k: i for i, k in enumerate(airif.occupied(cfg))}
    return np.array([index[pair[side]] for pair in airif.pilot_subcarriers(cfg)])


@cocotb.test()
async def update_period(dut):
    """M = 2, 60 symbols, 2% residual offset, no noise: one update every M symbols, converging as fast as the float model."""
    tb = await bench(dut, seed=91)
    require_loop(tb)
    cfg = tracking_config(7, track_period=2, tag=0x39)
    n_fft = airif.fft_size(cfg)
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), drift=TARGET3_DRIFT)
    stream = await send_bursts(tb, cfg, [scenario])
    check_monitors(tb, [(0, cfg)])
    updates = [(u["symbol"], u["delta"]) for _, u in tb.taps.seen["upd"]]
    assert updates, "no frequency update was sent"

    # Check every update against the model's
    trace = tb.stream.run.bursts[0]
    expected = [(u[1], u[2]) for _, u, _ in trace.orders if u is not None]
    assert updates == expected, f"updates {updates[:4]}, model {expected[:4]}"

    # Compare the commanded word's residual after every period with the float model's
    truth = scenario.epsilon + TARGET3_DRIFT
    word, _ = tb.nco.words[(0, 0, 0, 0)]
    commanded = (word + np.cumsum([delta for _, delta in updates])) / 2**32 * n_fft
    result = float_receiver(tb, cfg, stream, 0)
    ideal = np.array([c for _, c in result.commanded])
    rtl_error = np.abs(commanded[: len(ideal)] - truth)
    float_error = np.abs(ideal - truth)

    def settled(errors):
        above = np.nonzero(errors > 0.1 * TARGET3_DRIFT)[0]
        return 0 if len(above) == 0 else int(above[-1]) + 1

    tb.log.info("residual after each period (subcarriers): RTL %s", np.array2string(rtl_error[:12], precision=4))
    tb.log.info("                                          float %s", np.array2string(float_error[:12], precision=4))
    tb.log.info("R9: %d updates for %d periods, settled within 10%% of the drift after %d periods (float model %d), final error %.5f (float %.5f)",
                len(updates), cfg["num_symbols"] // cfg["track_period"], settled(rtl_error), settled(float_error), rtl_error[-1], float_error[-1])
    assert settled(rtl_error) <= settled(float_error) + 1, "the loop settles later than the float model"
    assert rtl_error[-1] <= max(2 * float_error[-1], 1e-3), "final residual above the float model's"


@cocotb.test()
async def pilot_span_ramp(dut):
    """Two pairs at the minimum legal span, N = 256, 25 dB, no sampling offset: band-edge EVM with the ramp within 0.2 dB of the ramp bypassed."""
    tb = await bench(dut, seed=101, records=True)
    half = int(0.4 * 256)
    pairs = [-(half // 2), half - half // 2 - 1]
    cfg = tracking_config(8, pilot_bin=pairs, modulation=airif.QAM16, num_symbols=40, tag=0x3A)
    assert pairs[-1] + 1 - pairs[0] == half, "not the minimum span"
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=25.0)
    stream = await send_bursts(tb, cfg, [scenario])
    check_monitors(tb, [(0, cfg)])

    # Undo each symbol's ramp at the band edge and compare the EVM both ways
    points = equalized_points(tb.taps)
    slopes = {c["symbol"]: c["slope"] for _, c in tb.taps.seen["corr"]}
    subcarriers = airif.data_subcarriers(cfg)
    edge = np.abs(subcarriers) >= 0.8 * half
    applied, bypassed, worst = np.zeros(2), np.zeros(2), 0.0
    for d in range(cfg["num_symbols"]):
        sent = stream.bursts[0].burst.points[d][edge]
        ramp = np.exp(2j * np.pi * slopes[d] * subcarriers[edge] / 2**18)
        applied += evm_parts(points[(0, d)][edge], sent)
        bypassed += evm_parts(points[(0, d)][edge] * ramp, sent)
        worst = max(worst, abs(slopes[d]) * half / 2**18 * 2 * np.pi)
    difference = 10 * np.log10(applied[0] / applied[1]) - 10 * np.log10(bypassed[0] / bypassed[1])
    tb.log.info("R10: pairs %s, band-edge EVM %.2f dB with the ramp, %.2f dB without, difference %+.2f dB, largest ramp at the edge %.4f rad",
                pairs, 10 * np.log10(applied[0] / applied[1]), 10 * np.log10(bypassed[0] / bypassed[1]), difference, worst)
    assert difference <= 0.2, f"the ramp costs {difference:.2f} dB at the band edge"


@cocotb.test()
async def window_drift(dut):
    """Sampling clock drift of HM_PPM over HM_SYMBOLS symbols: the window follows it one sample at a time, records bit-exact."""
    fft_log2 = env_int("HM_FFT_LOG2", 7)
    n_fft = 1 << fft_log2
    symbols = env_int("HM_SYMBOLS", 1023)
    ppm = float(os.environ.get("HM_PPM", "320"))
    tb = await bench(dut, seed=111, watchdog_cycles=400_000)
    require_loop(tb)
    cfg = sized_config(fft_log2, n_fft // 16, num_symbols=symbols, modulation=airif.QPSK, ant_mask=0x1, tag=0x3B)
    status = await configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB, ppm=ppm)
    await send_bursts(tb, cfg, [scenario])
    check_monitors(tb, [(0, cfg)])

    # Compare the landed shifts with the drift
    shifts = tb.taps.seen.get("shift", [])
    length = n_fft + cfg["cp_len"]
    drift = ppm * 1e-6 * (2 * n_fft + (symbols + 2) * length)
    moved = [tb.nco.words[(0, 0, 2, d)][1] - tb.nco.words[(0, 0, 2, 0)][1] - d * length for d in range(symbols)]
    # A receiver clock that runs fast sees every symbol early, so the window must move earlier
    lag = [-ppm * 1e-6 * (2 * n_fft + (d + 2) * length + cfg["cp_len"]) - m for d, m in enumerate(moved)]
    tb.log.info("S3: %.1f samples of drift over %d symbols, %d shift orders, window %d samples moved, largest lag %.2f samples, %d bit errors",
                drift, symbols, len(shifts), moved[-1], max(np.abs(lag)), tb.scoreboard.bit_errors)
    assert max(np.abs(lag)) <= 2.0, f"the window lags the symbols by {max(np.abs(lag)):.2f} samples"
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors"
