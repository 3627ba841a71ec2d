"""Preemption after an earlier cut, and burst activity after window shifts."""

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
from drop_tests import DATA_FRAME, boundary, drop_bench, drop_config
from hm_model import airif, channel, receiver, stimulus
from hm_reconfig import kept_symbols, symbol_end
from reconfig_tests import CAUSE, SNR_DB, Harness, clip_samples, irq_mask
from stall_tests import TIME_MASK, gap_vector

RECUT_SYMBOLS = 20
NEW_BURST_SYMBOL = 10

# Vectors from the new burst's start at which antenna 1 stops, after its candidate and before its lock
LOSS_AFTER_START = 300

# The output is held from shortly after the new burst's start until well after its lock (about 432 vectors
# after its start), so that the cut burst's last record cannot leave before the lock and end its record
HOLD_FROM = 100
HOLD_UNTIL = 520

BURST_TIMEOUT = 2000
STALL_CLOCKS = 3000

# Later window shifts come from a transmitter clock this much slower than the receiver's. Larger offsets
# lower the acquisition metric of two antennas below the reset lock threshold.
DRIFT_PPM = -250.0
DRIFT_SYMBOLS = 255

# The late antenna must fall inside the last frame's window, which ends 4 vectors before the moved symbol end
WINDOW_ADVANCE = 4
LATE_AFTER_END = 2
CLIP_LIMIT_RESET = 8


class OutputGate:
    """Pause flags of the LLR sink that hold m_llr_tready low while the gate is closed."""

    def __init__(self, tb):
        self.closed = False
        tb.sink.set_pause_generator(self.pauses())

    def pauses(self):
        while True:
            yield self.closed


async def wait_arrival(h, watch, vector):
    """Wait for a vector on the watch's healthy antenna, because the harness's arrivals stop at a late antenna."""
    while watch.arrival_clock(vector) is None:
        await ClockCycles(h.dut.clk, 8)
    return watch.arrival_clock(vector)


def model_run(h, stream, cfg, late=None, requests=None, cuts=None):
    """The model's records of one chunk from the harness's DC state, which must be exact after reset."""
    antennas = airif.antennas(cfg)
    assert all(h.dc_low[a] == h.dc_high[a] for a in antennas), "the DC state is a range, so the model is not exact"
    options = receiver.Options(num_antennas=h.tb.num_antennas, dc_state=list(h.dc_low), substituted=late,
                               request_vectors=requests, clip_limit=h.clip_limit, cuts=cuts)
    return receiver.Receiver(options).run_stream(stream.re, stream.im, [(0, cfg)])


def compare_with_model(h, run, items, label):
    for number, item in enumerate(items):
        want = {(r.header["symbol"], r.header["abort"]): r for r in run.records if r.header["burst_id"] == number}
        for text in Harness.compare(item, want)[:4]:
            h.board.error(f"{label}: burst {item.burst_id}: {text}")
        h.log.info("%s: burst %s records (symbol, abort, ant_drop) %s, model %s", label, item.burst_id,
                   [(r.header["symbol"], r.header["abort"], r.header["ant_drop"]) for r in item.records],
                   sorted((k[0], k[1], r.header["ant_drop"]) for k, r in want.items()))


def splice(h, cfg):
    """An S-symbol burst and a second burst that starts in the middle of the first one's data symbol 10."""
    n_fft = airif.fft_size(cfg)
    old = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=0)
    new = h.burst_chunk([cfg], lead=0, tail=400)
    old_start = old.bursts[0].start
    junction = boundary(old_start, cfg, DATA_FRAME + NEW_BURST_SYMBOL) + (n_fft + cfg["cp_len"]) // 2
    re = [np.concatenate([a[:junction], b]) for a, b in zip(old.re, new.re)]
    im = [np.concatenate([a[:junction], b]) for a, b in zip(old.im, new.im)]
    placed = stimulus.PlacedBurst(new.bursts[0].burst, new.bursts[0].scenario, junction)
    return stimulus.Stream(re, im, [old.bursts[0], placed]), old_start, junction


async def preempt_after_cut(dut, seed, tag, cause, label):
    """A burst b + 1 starts inside data symbol 10 of burst b, which an antenna loss or the burst timeout cuts before b + 1 locks.

    The lock must cut b again to the symbols that end before b + 1's
    start, so that b's abort record names data symbol 9, CNT_ABORTS counts
    both cuts and LB_RESULT shows cause 1 when b closes.
    """
    cfg = drop_config(7, 8, tag, num_symbols=RECUT_SYMBOLS, ant_mask=0x3)
    loss = cause == CAUSE["antennas"]
    tb, h, watch = await drop_bench(dut, seed=seed, cfg=cfg, healthy=(0,) if loss else (0, 1))
    gate = OutputGate(tb)
    period = cfg["sample_period"]

    # Place the earlier cut
    stream, old_start, junction = splice(h, cfg)
    skips = holds = None
    late = None
    drops = []
    if loss:
        clip_at = gap_vector(old_start, cfg, 3)
        clip_samples(stream, 0, clip_at, 1)
        stop = junction + LOSS_AFTER_START
        skips = {1: [(stop, stream.length - stop)]}
        late = {1: [(stop, None)]}
        last_active = stop
        drops = [clip_at, stop]
    else:
        await hm_regs.write(tb, "BURST_TIMEOUT", BURST_TIMEOUT)
        stop = boundary(old_start, cfg, DATA_FRAME + 12)
        holds = {a: [(stop, STALL_CLOCKS)] for a in range(tb.num_antennas)}
        last_active = stop - 1
    earlier = kept_symbols(old_start, cfg, stop)
    chunk = h.send_stream(stream, period, holds=holds, skips=skips)
    items = h.plan(stream, chunk, latency_checked=False)
    for item in items:
        item.slot = h.slot
        item.ant_drop = None
    old, new = items
    old.kept = kept_symbols(old.start, cfg, new.start)
    tb.log.info("%s: b + 1 at chunk vector %d, inside data symbol %d of b, earlier cut at chunk vector %d keeps %d of %d "
                "symbols, the lock must keep %d", label, junction, NEW_BURST_SYMBOL, stop, earlier, RECUT_SYMBOLS, old.kept)
    assert old.kept < earlier < RECUT_SYMBOLS

    # Hold the output across b + 1's lock
    await wait_arrival(h, watch, chunk + junction + HOLD_FROM)
    gate.closed = True
    closed = h.now()
    await wait_arrival(h, watch, chunk + junction + HOLD_UNTIL)
    gate.closed = False
    tb.log.info("%s: output held for %d clocks", label, h.now() - closed)

    # Check the last-burst registers as soon as b closes, before b + 1 does
    for _ in range(200):
        if old.aborts or old.complete or tb.watchdog.failed:
            break
        await ClockCycles(dut.clk, 100)
    if not old.aborts:
        h.board.error(f"{label}: burst b closed without an abort record")
    else:
        tb.log.info("%s: b's abort record names symbol %d, none valid %d, %d records beyond the cut left before it",
                    label, old.aborts[0]["symbol"], old.aborts[0]["none_valid"], old.beyond)
        await h.check_last_burst(old, f"{label}, burst b", cause=CAUSE["preemption"], ant_drop=int(loss))
    await h.drain()
    if not await h.wait_complete(items, 120_000):
        h.board.error(f"{label}: the bursts did not finish")

    # Compare with the model, which takes the earlier cut as placed here
    requests = watch.request_vectors(chunk, stream.length, [chunk + v for v in drops])
    run = model_run(h, stream, cfg, late=late, requests=requests, cuts={0: (earlier, cause, last_active)})
    compare_with_model(h, run, items, label)
    trace = run.bursts[0]
    if (trace.kept, trace.cause) != (old.kept, CAUSE["preemption"]):
        h.board.error(f"{label}: the model keeps {trace.kept} symbols with cause {trace.cause}")

    # Check counters, b + 1's last-burst registers and interrupts
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += 2
    h.expected["CNT_ABORTS"] += 2
    h.expected["CNT_DROPPED_SYMBOLS"] += RECUT_SYMBOLS - old.kept
    h.expected["CNT_ANT_DROPS"] += 2 if loss else 0
    await h.check_counters(label)
    await h.check_last_burst(new, f"{label}, burst b + 1", ant_drop=int(loss))
    pending = irq_mask("BURST_ADMITTED", "BURST_DONE", "BURST_ABORT")
    if loss:
        pending |= irq_mask("ANT_DROP")
    await h.check_irq(pending, label)
    watch.check()
    h.finish(allow_latency=True)


@cocotb.test()
async def preempt_after_antenna_loss(dut):
    """Antenna 0 clips out in data symbol 3 and antenna 1 stops before b + 1 locks; the lock cuts b again."""
    await preempt_after_cut(dut, 121, 0xA1, CAUSE["antennas"], "preemption after an antenna-loss cut")


@cocotb.test()
async def preempt_after_timeout(dut):
    """Every source stalls in the prefix of b's data symbol 12 until the burst timeout cuts b; b + 1's lock cuts it again."""
    await preempt_after_cut(dut, 122, 0xA2, CAUSE["timeout"], "preemption after a burst-timeout cut")


@cocotb.test()
async def late_in_shifted_window(dut):
    """Antenna 1 goes late after the nominal end of the last data symbol, inside its window moved later by drift."""
    label = "late antenna inside the shifted last window"
    cfg = drop_config(7, 8, 0xA3, num_symbols=DRIFT_SYMBOLS, ant_mask=0x3, modulation=airif.QPSK)
    tb, h, watch = await drop_bench(dut, seed=123, cfg=cfg, healthy=(0,), clip_limit=CLIP_LIMIT_RESET)
    n_fft = airif.fft_size(cfg)
    last = DRIFT_SYMBOLS - 1
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, h.rng), snr_db=SNR_DB, ppm=DRIFT_PPM)
    stream = h.burst_chunk([cfg], scenarios=[scenario], lead=2 * n_fft + 200, tail=300)
    start = stream.bursts[0].start

    # Stop antenna 1 just after the nominal end of the last data symbol
    stop = symbol_end(start, cfg, last) + LATE_AFTER_END
    chunk = h.send_stream(stream, cfg["sample_period"], skips={1: [(stop, stream.length - stop)]})
    (item,) = h.plan(stream, chunk)
    item.slot = h.slot
    item.ant_drop = (last,)
    tb.log.info("%s: %d symbols at %+.0f ppm, antenna 1 late from chunk vector %d, %d after the nominal end of data "
                "symbol %d", label, DRIFT_SYMBOLS, DRIFT_PPM, stop, LATE_AFTER_END, last)
    await h.drain()
    if not await h.wait_complete([item], 300_000):
        h.board.error(f"{label}: the burst did not finish")

    # Read the landed shift sum of the last frame from its request
    final_first = chunk + receiver.frame_first(start, cfg, last + DATA_FRAME)
    seen = [first for _, first in watch.requests if (first - final_first) & TIME_MASK < 64 or
            (final_first - first) & TIME_MASK < 64]
    sigma = None
    if seen:
        moved = (seen[-1] - final_first) & TIME_MASK
        sigma = moved - (1 << 24) if moved >> 23 else moved
    window_end = symbol_end(start, cfg, last) - WINDOW_ADVANCE + (sigma or 0)
    tb.log.info("%s: last frame moved by %s samples, its window ends %s vectors after the late vector", label, sigma,
                window_end - stop)
    if sigma is None or window_end < stop:
        h.board.error(f"{label}: the last window (shift {sigma}) does not reach the late vector, so the case was not reached")

    # Compare with the model
    requests = watch.request_vectors(chunk, stream.length, [chunk + stop])
    run = model_run(h, stream, cfg, late={1: [(stop, None)]}, requests=requests)
    compare_with_model(h, run, [item], label)
    trace = run.bursts[0]
    tb.log.info("%s: model shift sum %d, drop vectors %s", label, trace.sigma, trace.drops)
    if trace.sigma != sigma:
        h.board.error(f"{label}: the model moves the last frame by {trace.sigma}, the design by {sigma}")

    # Check counters, the last-burst registers and interrupts
    await ClockCycles(dut.clk, 400)
    h.expected["CNT_BURSTS"] += 1
    h.expected["CNT_ANT_DROPS"] += 1
    await h.check_counters(label)
    await h.check_last_burst(item, label, ant_drop=1)
    await h.check_irq(irq_mask("BURST_ADMITTED", "BURST_DONE", "ANT_DROP"), label)
    watch.check()
    h.finish()
