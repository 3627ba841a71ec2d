"""Top-level tests of open bursts piling up behind a held-off output."""

import os

import cocotb
from cocotb.triggers import ClockCycles

import hm_regs
import holdoff_tests as holdoff
import tracking_tests as tracking
from hm_model import airif, channel, stimulus
from hm_replay_env import hold_output

BUILD = int(os.environ.get("HM_BUILD", "0"))
SNR_DB = 35.0
SYMBOLS = 6
MAX_OPEN = 8
CAUSE_OVERFLOW = 2
IRQ_OVERFLOW = 1 << 7

# Clocks that every admitted burst gets to close after the release, and the idle limit of the watchdog
CLOSE_CLOCKS = 400_000
IDLE_CLOCKS = 200_000


def ring_depth(build_word):
    """Input ring depth in sample vectors from BUILD[20:16]."""
    return 1 << hm_regs.field(build_word, 16, 5)


def closing_records(records, burst_id):
    """Records of one burst that close it: its abort record or the data record with the last flag."""
    return [r for r in records if r.header["burst_id"] == burst_id and r.header["last"]]


def check_closed_once(tb, burst_ids, symbols):
    """Every burst closes exactly once, with all its records or with its kept records and one abort record."""
    kept = {}
    for burst_id in burst_ids:
        mine = [r.header for r in tb.decoder.records if r.header["burst_id"] == burst_id]
        closing = [h for h in mine if h["last"]]
        data = [h["symbol"] for h in mine if not h["abort"]]
        aborts = [h for h in mine if h["abort"]]
        assert len(closing) == 1, f"burst {burst_id} closes {len(closing)} times"
        if aborts:
            assert len(aborts) == 1, f"burst {burst_id} has {len(aborts)} abort records"
            count = 0 if aborts[0]["none_valid"] else aborts[0]["symbol"] + 1
            assert data == list(range(count)), f"burst {burst_id} delivers {data} before its abort record of {count} symbols"
            kept[burst_id] = count
        else:
            assert data == list(range(symbols)), f"burst {burst_id} delivers symbols {data}"
    return kept


async def piled_bursts(dut, count):
    """Send `count` bursts back to back with the output held, release it and check that every burst closes."""
    tb = await tracking.bench(dut, seed=600 + count + 10 * BUILD, ports=True, watchdog_cycles=IDLE_CLOCKS)
    tb.bit_exact = False
    tb.scoreboard = holdoff.DeferredScoreboard(tb.log)
    assert count <= MAX_OPEN, f"{count} bursts can exceed the {MAX_OPEN} open bursts"

    # Take the reset set with S = 6 and hold the output from the start
    cfg = dict(hm_regs.default_config(BUILD), num_symbols=SYMBOLS, tag=0x60 + count)
    assert await hm_regs.configure(tb, cfg) == 0, "the reset set with S = 6 was rejected"
    depth = ring_depth(await hm_regs.read(tb, "BUILD"))
    n_fft = airif.fft_size(cfg)
    hold_output(tb)
    tb.idle_allowed = True

    # Send the bursts one prefix apart
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB) for _ in range(count)]
    stream = stimulus.burst_stream([cfg] * count, scenarios, tb.num_antennas, tb.rng, gap=cfg["cp_len"], lead=2 * n_fft + 600)
    tb.send(stream.re, stream.im)
    last = stream.bursts[-1]
    end = last.start + 2 * n_fft + (SYMBOLS + 2) * (n_fft + cfg["cp_len"]) - 1
    tb.log.info("%d bursts of N = %d, S = %d with the output held, last sample at vector %d, ring of %d vectors",
                count, n_fft, SYMBOLS, end, depth)

    # Release the output four ring depths after the last burst ends
    await tracking_wait_vector(tb, end)
    hold = 4 * depth * cfg["sample_period"]
    await ClockCycles(dut.clk, hold)
    admitted = await hm_regs.read(tb, "CNT_BURSTS")
    tb.log.info("releasing the output %d clocks after the last burst, %d bursts admitted, %d records out", hold, admitted,
                len(tb.decoder.records))
    assert len(tb.decoder.records) == 0, f"{len(tb.decoder.records)} records left while the output was held"
    tb.set_backpressure("none")
    tb.idle_allowed = False

    # Wait until every admitted burst has closed, or the watchdog finds no transfer
    closed = await holdoff.wait_closed(tb, admitted, CLOSE_CLOCKS)
    await ClockCycles(dut.clk, 2000)
    tb.log.info("bursts %s closed of %d admitted", sorted(closed), admitted)
    assert tb.watchdog.failed is None, f"{tb.watchdog.failed}, bursts {sorted(set(range(admitted)) - closed)} still open"
    assert closed == set(range(admitted)), f"bursts {sorted(set(range(admitted)) - closed)} still open"
    assert admitted == count, f"{admitted} of {count} bursts admitted"
    tb.assert_clean(allow_missing=True)
    kept = check_closed_once(tb, range(admitted), SYMBOLS)
    tb.log.info("abort records (burst, kept symbols) %s", sorted(kept.items()))
    compared = holdoff.compare_with_cuts(tb, kept)
    assert compared == len(tb.decoder.records), f"{compared} of {len(tb.decoder.records)} records compared with the model"

    # Check the counters against the abort records, which are all overflow cuts here
    counters = {name: await hm_regs.read(tb, name) for name in ("CNT_BURSTS", "CNT_MISSING_LOCKS", "CNT_ABORTS",
                                                                  "CNT_DROPPED_SYMBOLS", "CNT_OVERFLOWS")}
    status = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("counters %s, IRQ_STATUS 0x%03x", counters, status)
    assert counters["CNT_MISSING_LOCKS"] == 0, f"CNT_MISSING_LOCKS {counters['CNT_MISSING_LOCKS']} with at most {MAX_OPEN} open"
    assert counters["CNT_ABORTS"] == len(kept), f"CNT_ABORTS {counters['CNT_ABORTS']} for {len(kept)} abort records"
    dropped = sum(SYMBOLS - k for k in kept.values())
    assert counters["CNT_DROPPED_SYMBOLS"] == dropped, f"CNT_DROPPED_SYMBOLS {counters['CNT_DROPPED_SYMBOLS']}, abort records give {dropped}"
    if kept:
        assert counters["CNT_OVERFLOWS"] >= len(kept) and status & IRQ_OVERFLOW, "a burst was cut without an overflow count and interrupt"
    else:
        assert counters["CNT_OVERFLOWS"] == 0, f"CNT_OVERFLOWS {counters['CNT_OVERFLOWS']} and no burst cut"
    closing = [r for r in tb.decoder.records if r.header["last"]][-1].header["burst_id"]
    result = await hm_regs.read(tb, "LB_RESULT")
    seen = (hm_regs.field(result, 0, 10), hm_regs.field(result, 16, 3))
    want = (kept.get(closing, SYMBOLS), CAUSE_OVERFLOW if closing in kept else 0)
    assert seen == want, f"LB_RESULT symbols and cause {seen} for burst {closing}, expected {want}"

    # Check that the open places came back: a later burst is received whole
    later = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB)],
                                  tb.num_antennas, tb.rng, lead=600)
    before = len(tb.decoder.records)
    tb.send(later.re, later.im)
    await tb.drain_inputs()
    closed = await holdoff.wait_closed(tb, admitted + 1, CLOSE_CLOCKS)
    await ClockCycles(dut.clk, 2000)
    assert admitted in closed, f"the burst after the release did not close, bursts {sorted(closed)}"
    fresh = [r.header for r in tb.decoder.records[before:]]
    tb.log.info("burst after the release: %s", [(h["burst_id"], h["symbol"], h["abort"]) for h in fresh])
    assert [(h["burst_id"], h["symbol"], h["abort"]) for h in fresh] == [(admitted, d, 0) for d in range(SYMBOLS)], \
        "the burst after the release was not received whole"
    holdoff.compare_with_cuts(tb, kept)
    assert await hm_regs.read(tb, "CNT_BURSTS") == admitted + 1, "CNT_BURSTS after the later burst"


async def tracking_wait_vector(tb, vector):
    """Wait until sample vector `vector` is complete at the antenna ports."""
    while len(tb.taps.vector_clock) <= vector:
        await ClockCycles(tb.dut.clk, 64)
        assert tb.watchdog.failed is None, tb.watchdog.failed


@cocotb.test()
async def three_bursts_held(dut):
    """Three bursts back to back at the reset set with the output held from the start all close."""
    await piled_bursts(dut, 3)


@cocotb.test()
async def many_bursts_held(dut):
    """Seven bursts back to back with the output held, at most eight open, all close and free their places."""
    await piled_bursts(dut, 7)

