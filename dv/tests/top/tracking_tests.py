"""Top-level tests of FFT sizes, latency at full load and pilot tracking."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus
from hm_monitors import DerotatorMonitor, check_update_periods, track_taps

BUILD = int(os.environ.get("HM_BUILD", "0"))
FULL = os.environ.get("HM_FULL") == "1"
HIGH_SNR_DB = 30.0
LATENCY_MARGIN = 600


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
    tb.nco = DerotatorMonitor(dut, tb.log)
    tb.taps = track_taps(dut, records=records)
    if ports:
        tb.taps.watch_ports(tb.num_antennas)
    cocotb.start_soon(tb.nco.run())
    cocotb.start_soon(tb.taps.run())
    return tb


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
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=gap, lead=lead_vectors(cfg))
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
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"N={1 << fft_log2} CP={cp_len} rejected with reason {status}"
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB, multipath=True)
    await send_bursts(tb, cfg, [scenario, scenario])
    check_monitors(tb, [(0, cfg), (1, cfg)])


@cocotb.test()
async def full_load_latency_2048(dut):
    """N = 2048, CP = 128, W = 16, four antennas at R = 4: every data symbol's last LLR within 2T + 600 clocks."""
    symbols = env_int("HM_SYMBOLS", 30)
    tb = await bench(dut, seed=61, ports=True, watchdog_cycles=400_000)
    cfg = sized_config(11, 128, num_symbols=symbols, modulation=airif.QPSK, acq_window=16, tag=0x21)
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"rejected with reason {status}"
    stream = await send_bursts(tb, cfg, [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=HIGH_SNR_DB)])
    check_monitors(tb, [(0, cfg)])

    # Latency of every data symbol from its last useful sample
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
