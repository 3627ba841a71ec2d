"""Top-level release checks"""

import math
import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge, Timer

import hm_regs
import latency_tests as latency
import reconfig_tests as reconfig
import replay_tests as block
import tracking_tests as tracking
from hm_env import ExpectedBurst, Scoreboard, Testbench
from hm_model import airif, channel, detect, ingress, replay, stimulus
from hm_reconfig import describe, symbol_end
from hm_replay_env import PartialScoreboard

BUILD = int(os.environ.get("HM_BUILD", "0"))

# Join skew K, and the clocks from a vector's acceptance to the start of its vector in the join
JOIN_SKEW = 4
JOIN_START = JOIN_SKEW + 2

# Clocks from the commit's access phase to the first clock in which the accepted set can be applied
VALIDATION_EDGES = 5

# From the edge that loads a vector's last sample into smp_o, the clocks until no burst streams
STREAM_END_CLOCKS = 3

# The active slot changes at the end of the clock in which the set is applied, and the join sees it one clock later
JOIN_SEES = 2

# Clocks from the last sample of a vector at the detector to the armed level that it decides
DETECTOR_LATENCY = 27

# Vectors before the last useful vector over which the detector must stay below its arm level
ARM_CHECK_VECTORS = 64

IRQ_BURST_ABORT = 1 << 5
CAUSE_REPLAY_TIMEOUT = 5

# REPLAY_TIMEOUT of the test beside a live burst. The reader idles 532 clocks while the
# replayed CES2 is estimated and 1,469 clocks while a live burst's first frames catch up
# (N = 128, CP = 8, two antennas at R = 4), so 1,000 aborts only beside the live burst.
BESIDE_LIVE_TIMEOUT = 1000

# Noise between the bursts of the raised-threshold test, after the first one
RAISED_GAP_VECTORS = 300
SNR_10_DB = 10.0


# Activation of antenna-mask changes


def mask_set(log2, cp, mask, tag):
    """Four-symbol QPSK set at R = 4 on `mask`, with the pilots over the band."""
    return reconfig.full_load_config(log2, cp, ant_mask=mask, num_symbols=4, tag=tag)


def join_vector(arrivals, first, clock):
    """First vector from `first` on whose vector starts in the join at or after `clock`."""
    vector = first
    while vector < len(arrivals) and arrivals[vector] + JOIN_START < clock:
        vector += 1
    return vector


def stream_end_clock(arrivals, cfg, vector):
    """Clock from which no burst streams, when `vector` is the last useful vector of the burst."""
    n_act = len(airif.antennas(cfg))
    loaded = arrivals[vector] + JOIN_START + n_act
    return loaded + STREAM_END_CLOCKS


def detector_levels(stream, cfg):
    """M16 of every vector of the chunk, computed by the detector model on the antennas of `cfg`."""
    antennas = airif.antennas(cfg)
    corr = detect.correlate([stream.re[a] for a in antennas], [stream.im[a] for a in antennas], airif.fft_size(cfg))
    return corr.m16, corr.valid


def check_disarmed(h, levels, cfg, begin, end, label):
    """The detector stays below its arm level from chunk vector `begin` to `end`, so armed_i never holds the set back."""
    m16, valid = levels
    arm = cfg["det_threshold"] >> 1
    window = slice(max(begin, 0), min(end, len(m16)))
    if not np.all(valid[window]):
        h.board.error(f"{label}: the detector window is not valid over chunk vectors {begin} to {end}")
        return
    peak = int(np.max(m16[window]))
    h.log.info("%s: highest M16 %d over chunk vectors %d to %d, arm level %d", label, peak, begin, end, arm)
    if peak >= arm:
        h.board.error(f"{label}: M16 reaches {peak} against the arm level {arm}, so the rule needs the armed level")


async def commit_now(h, enable=True):
    """Write CTRL.COMMIT, with ENABLE as given, and return the clock of the edge that ends its access phase.

    The clocks from the call to that edge are kept in h.commit_lead, so that
    a later commit can be placed on a chosen clock.
    """
    count = len(h.tb.commit_cycles)
    called = h.tb.cycle
    await hm_regs.write(h.tb, "CTRL", (hm_regs.CTRL_ENABLE if enable else 0) | hm_regs.CTRL_COMMIT)
    while len(h.tb.commit_cycles) <= count:
        await RisingEdge(h.dut.clk)
    edge = h.tb.commit_cycles[count]
    h.commit_lead = edge - called
    return edge


async def commit_before_vector(h, offset):
    """Commit so that a vector of the running chunk starts in the join `offset` clocks after the access phase ends.

    The chunk is paced at R clocks per vector, so the vector starts follow
    the last arrival in steps of R.
    """
    tb = h.tb
    period = h.chunk_period
    target = (tb.arrivals[-1] + JOIN_START - offset) % period
    edge = tb.cycle + h.commit_lead + 1
    edge += (target - edge) % period
    await ClockCycles(h.dut.clk, edge - h.commit_lead - tb.cycle)
    return await commit_now(h)


def armed_levels(h, stream, cfg):
    """Level of armed_o after every vector of the chunk, from the detector model on the conditioned samples.

    The level is high after a vector with a valid S whose M16 is at or above
    the arm level. A step that ends in state above has M16 at or above the
    threshold, so it needs no rule of its own. Every sample updates the DC
    state, because no burst is active. Returns one array per end of each
    antenna's DC range.
    """
    antennas = airif.antennas(cfg)
    levels = []
    for states in (h.dc_low, h.dc_high):
        y_re, y_im = [], []
        for a in antennas:
            frozen = np.zeros(len(stream.re[a]), dtype=bool)
            y_re.append(ingress.dc_remove(stream.re[a], frozen, states[a][0])[0])
            y_im.append(ingress.dc_remove(stream.im[a], frozen, states[a][1])[0])
        corr = detect.correlate(y_re, y_im, airif.fft_size(cfg))
        _, ready = detect.peak_sums(corr)
        levels.append(ready & (corr.m16 >= cfg["det_threshold"] >> 1))
    return levels


def observed_switch(h, first, length, mask):
    """First vector of the chunk that hm_ingress emits with antenna set `mask`, as a global vector."""
    position = h.probe.switch(first, length, mask)
    return None if position is None else first + position


@cocotb.test()
async def mask_activation(dut):
    """Antenna-mask changes take effect at the vector that the Activation rules give from the commit and the stimulus."""
    tb, h = await reconfig.bench(dut, seed=int(os.environ.get("HM_SEED", "91")), watchdog_cycles=400_000)
    rng = tb.rng

    # Start with three antennas, whose stream end falls exactly on a vector start, and end
    # with two, whose disarmed detector does the same
    first = mask_set(7, 8, 0x7, 0x61)
    steps = [
        ("inside", mask_set(7, 8, 0xE, 0x62)),
        ("gap", mask_set(9, 32, 0x6, 0x63)),
        ("inside", mask_set(9, 32, 0xF, 0x64)),
        ("inside", mask_set(7, 8, 0x9, 0x65)),
        ("gap", mask_set(7, 8, 0x3, 0x66)),
        ("armed", mask_set(7, 8, 0x1, 0x67)),
    ]
    # Place one gap commit with a vector start in the last clock before the join sees the set, and one in that clock
    gap_offsets = [VALIDATION_EDGES + 1 + JOIN_SEES - 1, VALIDATION_EDGES + 1 + JOIN_SEES]
    await h.start(first)
    h.start_model()
    h.watch_activations()
    results = []
    for number, (mode, nxt) in enumerate(steps, 1):
        old = h.active
        label = f"step {number} ({mode}), mask 0x{old['ant_mask']:x} to 0x{nxt['ant_mask']:x}"
        h.log.info("%s: %s to %s", label, describe(old), describe(nxt))
        await hm_regs.write_shadow(tb, nxt)
        period = old["sample_period"]
        arrivals = tb.arrivals

        # Commit in noise, where only the validator delays the set
        if mode == "gap":
            n_fft = airif.fft_size(old)
            length = 2 * n_fft + 400
            re, im = h.noise(length)
            first_vector = h.send(re, im, period)
            h.chunk_first = first_vector
            await h.wait_vector(first_vector + 2 * n_fft + 20)
            await ClockCycles(dut.clk, int(rng.integers(1, (length - 2 * n_fft - 80) * period)))
            offset = gap_offsets.pop(0)
            commit = await commit_before_vector(h, offset)
            reason = await hm_regs.commit_result(tb)
            await h.drain()
            await ClockCycles(dut.clk, 20)
            starts = [arrivals[v] + JOIN_START - commit for v in range(first_vector, len(arrivals))
                      if 0 <= arrivals[v] + JOIN_START - commit < 3 * period]
            h.log.info("%s: commit placed for a vector start %d clocks after it, vectors start %s clocks after it",
                       label, offset, starts)
            if offset not in starts:
                h.board.error(f"{label}: no vector starts {offset} clocks after the commit, so the case is not the one planned")
            applied = commit + VALIDATION_EDGES + 1
            expected = join_vector(arrivals, first_vector, applied + JOIN_SEES)
            levels = detector_levels(stimulus.Stream(re, im, []), old)
            check_disarmed(h, levels, old, 2 * n_fft, expected - first_vector + 8, label)
            seen = observed_switch(h, first_vector, length, nxt["ant_mask"])
            position = expected - first_vector
            h.noise_dc(re, im, airif.antennas(old), airif.antennas(nxt), range(position, position + 1))
            h.active = nxt
            h.slot = await h.active_slot()
            cfg = nxt

        # Commit while a training block arms the detector, with ENABLE clear so that no burst starts
        elif mode == "armed":
            n_fft = airif.fft_size(old)
            n_act = len(airif.antennas(old))
            await hm_regs.write(tb, "CTRL", 0)
            stream = h.burst_chunk([old], lead=2 * n_fft + 200, tail=150)
            first_vector = h.send_stream(stream)
            start = first_vector + stream.bursts[0].start
            await h.wait_vector(start + 2 * n_fft)
            await ClockCycles(dut.clk, int(rng.integers(1, n_fft // 4 * period)))
            commit = await commit_now(h, enable=False)
            reason = await hm_regs.commit_result(tb)
            await h.drain()
            await ClockCycles(dut.clk, 20)

            # Find the vector whose armed level the set waits for, from each end of the DC range
            def level_clock(vector):
                return arrivals[first_vector + vector] + JOIN_START + n_act + 1 + DETECTOR_LATENCY

            ready = commit + VALIDATION_EDGES + 1
            falls = set()
            for armed in armed_levels(h, stream, old):
                current = max(v for v in range(len(armed)) if level_clock(v) <= ready)
                if not armed[current]:
                    h.board.error(f"{label}: the detector is not armed when the set could apply, so the case is not the one planned")
                falls.add(next(v for v in range(current, len(armed)) if not armed[v]))
            if len(falls) > 1:
                h.board.error(f"{label}: the ends of the DC range disarm the detector after vectors {sorted(falls)}")
            fall = min(falls)
            applied = max(ready, level_clock(fall))
            expected = join_vector(arrivals, first_vector, applied + JOIN_SEES)
            seen = observed_switch(h, first_vector, stream.length, nxt["ant_mask"])
            h.log.info("%s: commit at clock %d, training block from vector %d, detector disarmed after vector %d, seen in clock %d",
                       label, commit, start, first_vector + fall, level_clock(fall))
            position = expected - first_vector
            h.noise_dc(stream.re, stream.im, airif.antennas(old), airif.antennas(nxt), range(position, position + 1))
            await hm_regs.write(tb, "CTRL", hm_regs.CTRL_ENABLE)
            h.active = nxt
            h.slot = await h.active_slot()
            cfg = nxt
        else:
            cfg = old

        # Send a burst on the active set
        n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
        stream = h.burst_chunk([cfg], lead=2 * n_fft + 200, tail=150)
        first_vector = h.send_stream(stream)
        items = h.plan(stream, first_vector)
        for item in items:
            item.slot = h.slot
        last_vector = symbol_end(items[0].start, cfg, cfg["num_symbols"] - 1)

        # Commit after the candidate and before the last data symbol ends, so the stream end holds the set back
        if mode == "inside":
            earliest = items[0].start + 2 * n_fft + n_fft // 2 + 40
            await h.wait_vector(earliest)
            room = (last_vector - 30 - earliest) * cfg["sample_period"]
            await ClockCycles(dut.clk, int(rng.integers(1, room)))
            commit = await commit_now(h)
            reason = await hm_regs.commit_result(tb)
        await h.drain()
        if not await h.wait_complete(items, 4 * reconfig.latency_bound(cfg) + 40_000):
            h.board.error(f"{label}: burst {[i.burst_id for i in items]} did not finish")

        # Work out where the set takes effect, and compare the records with the model switched on that vector
        if mode == "inside":
            end = stream_end_clock(arrivals, cfg, last_vector)
            applied = max(commit + VALIDATION_EDGES + 1, end)
            expected = join_vector(arrivals, first_vector, applied + JOIN_SEES)
            levels = detector_levels(stream, cfg)
            check_disarmed(h, levels, cfg, last_vector - first_vector - ARM_CHECK_VECTORS, expected - first_vector + 8, label)
            seen = observed_switch(h, first_vector, stream.length, nxt["ant_mask"])
            position = expected - first_vector
            h.model_chunk(stream, cfg, items, airif.antennas(nxt), range(position, position + 1))
            h.active = nxt
            h.slot = await h.active_slot()
            h.log.info("%s: commit at clock %d, last useful vector %d complete at clock %d, stream ends in clock %d",
                       label, commit, last_vector, arrivals[last_vector], end)
        else:
            h.model_chunk(stream, cfg, items)
            h.log.info("%s: commit at clock %d", label, commit)
        h.release(items)
        if reason != 0:
            h.board.error(f"{label}: commit rejected with reason {reason}")
        h.log.info("%s: set applied in clock %d, first vector with the new antennas expected at %d (clock %d), seen at %s",
                   label, applied, expected, arrivals[expected] + JOIN_START, seen)
        results.append((label, expected, seen))
    h.finish()
    wrong = [f"{label}: expected vector {want}, seen {got}" for label, want, got in results if got != want]
    tb.log.info("%d mask changes, %d placed as the Activation rules give, %d records compared with the model",
                len(results), len(results) - len(wrong), h.model_checked)
    assert not wrong, f"{len(wrong)} mask changes off their activation vector, first: {wrong[0]}"


# Latency at a raised detector threshold


def plateau_entry(threshold, snr=SNR_10_DB):
    """F_b of the PLATEAU rule for the bin of `threshold`, from the plateau-start formula; None when the bin has none."""
    highest = (4096 * (threshold >> 12) + 4095) / 65536
    if highest > (1 + 1 / snr) ** -2:
        return None
    root = math.sqrt(highest)
    return math.floor(1024 * (1 - root * (1 + 2 / snr) / (2 - root)))


def largest_plateau(fft_log2, threshold):
    """Largest det_plateau with 4096 det_plateau <= (F_b << fft_log2) + 17408."""
    entry = plateau_entry(threshold)
    return None if entry is None else min(((entry << fft_log2) + 17408) // 4096, 255)



@cocotb.test()
async def raised_threshold_latency(dut):
    """N = 128, CP = 8, four antennas at full load, 10 dB, det_threshold 0x8FFF at its largest det_plateau: every symbol on time."""
    bursts = int(os.environ.get("HM_RAISED_BURSTS", "3"))
    symbols = int(os.environ.get("HM_LATENCY_SYMBOLS", "8"))
    threshold = 0x8FFF
    tb = Testbench(dut, build=BUILD, seed=93)
    await tb.start()
    probe = latency.Probe(dut, tb.num_antennas)
    cocotb.start_soon(probe.run())

    # Take the largest det_plateau that the PLATEAU rule accepts, and check that one more is rejected
    plateau = largest_plateau(7, threshold)
    tb.log.info("det_threshold 0x%04x: F_b %s, largest det_plateau at N = 128 is %s", threshold, plateau_entry(threshold), plateau)
    assert plateau is not None, f"the PLATEAU rule takes no det_plateau at 0x{threshold:04x}"
    cfg = latency.widest_config(7, 8, symbols)
    cfg.update(det_threshold=threshold, det_plateau=plateau, tag=0x68)
    reason = await hm_regs.configure(tb, dict(cfg, det_plateau=plateau + 1, tag=0x67))
    assert reason == hm_regs.REASONS["PLATEAU"], f"det_plateau {plateau + 1} at 0x{threshold:04x} gave reason {reason}"
    reason = await hm_regs.configure(tb, cfg)
    assert reason == 0, f"det_plateau {plateau} at 0x{threshold:04x} rejected with reason {reason}"
    tb.stream.activations = tb.stream.activations[-1:]

    # Send each burst after the detector's blind time and a gap, and take the lock decision from the model
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    period = (n_fft + cp) * cfg["sample_period"]
    bound = 2 * period + latency.LATENCY_MARGIN
    deadline = 3 * n_fft + 20 * cp - len(airif.data_subcarriers(cfg)) + latency.ACQ_MARGIN
    worst = 0
    late = []
    missed = []
    for number in range(bursts):
        epsilon = stimulus.random_offset(cfg, tb.rng)
        lead = 2 * n_fft + 600 if number == 0 else RAISED_GAP_VECTORS
        stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=SNR_10_DB)], tb.num_antennas, tb.rng,
                                       lead=lead, tail=100)
        start = tb.stream.vectors + stream.bursts[0].start
        before = len(tb.decoder.records)
        tb.send(stream.re, stream.im)
        trace = next((t for t in tb.stream.run.bursts if t.admitted and abs(t.start - start) <= cfg["acq_window"]), None)
        tb.scoreboard.expect(ExpectedBurst(cfg, stream.bursts[0].burst, locks=trace is not None))
        tb.log.info("burst %d: offset %+.2f at vector %d, model %s", number, epsilon, start,
                    "misses lock" if trace is None else f"admits it as burst {trace.burst_id}")
        await tb.drain_inputs()
        if trace is None:
            missed.append(number)
            await ClockCycles(dut.clk, 4 * period)
            continue
        await tb.wait_records(before + symbols, 4 * period * (symbols + 8) + 20_000)

        # Measure CES1 from the last training sample and every symbol from its last useful sample
        training_end = probe.vector_clock[start + 2 * n_fft - 1]
        ces1 = probe.after("request", training_end)
        latencies = []
        for d in range(symbols):
            end = probe.record_end.get((trace.burst_id, d))
            last_sample = probe.vector_clock[start + 2 * n_fft + (d + 3) * (n_fft + cp) - 1]
            latencies.append(None if end is None else end - last_sample)
        tb.log.info("burst %d: CES1 request %s clocks after the last training sample (A_max %d), latencies %s, bound %d", number,
                    None if ces1 is None else ces1 - training_end, deadline, latencies, bound)
        for d, clocks in enumerate(latencies):
            if clocks is None or clocks > bound:
                late.append((number, d, clocks))
            else:
                worst = max(worst, clocks)
    await ClockCycles(dut.clk, 10)
    tb.assert_clean()
    locked = bursts - len(missed)
    tb.log.info("%d of %d bursts admitted by the model, %d records compared with the model, worst latency %d against %d, "
                "%d bit errors in %d bits", locked, bursts, tb.scoreboard.model_checked, worst, bound, tb.scoreboard.bit_errors,
                tb.scoreboard.bits)
    assert not missed, f"the model misses lock on bursts {missed} at 10 dB"
    assert tb.scoreboard.model_checked == locked * symbols, f"{tb.scoreboard.model_checked} of {locked * symbols} records compared"
    assert not late, f"{len(late)} symbols (burst, symbol, clocks) over the bound {bound}: {late[:6]}"


# Replay timeout beside a live burst


async def last_burst_after_abort(tb, burst_id, closed):
    """Read LB_ID and LB_RESULT as soon as the abort record of `burst_id` has left, and note whether another burst had closed."""
    while not any(r.header["burst_id"] == burst_id and r.header["abort"] for r in tb.decoder.records):
        await ClockCycles(tb.dut.clk, 8)
    ident = await hm_regs.read(tb, "LB_ID")
    result = await hm_regs.read(tb, "LB_RESULT")
    others = any(r.header["burst_id"] != burst_id and r.header["last"] for r in tb.decoder.records)
    closed.append((ident, result, others))


def idle_runs(takes, frame):
    """Clocks in which the replay reader was idle between consecutive takes."""
    return [int(later - earlier - frame) for earlier, later in zip(takes, takes[1:])]


@cocotb.test()
async def replay_timeout_beside_live(dut):
    """A live burst holds a replay off past REPLAY_TIMEOUT: the replay aborts as specified and the live burst is exact."""
    live_symbols = int(os.environ.get("HM_LIVE_SYMBOLS", "8"))
    timeout = int(os.environ.get("HM_REPLAY_TIMEOUT", str(BESIDE_LIVE_TIMEOUT)))
    tb = await block.bench(dut, seed=95, watchdog_cycles=400_000)
    requests = latency.Probe(dut, tb.num_antennas)
    cocotb.start_soon(requests.run())
    cfg_a = block.block_config(7, 8, 0x3, 16, 0x6A)
    cfg_b = dict(cfg_a, block_mode=0, num_symbols=live_symbols, tag=0x6B)
    n_fft, n_act = airif.fft_size(cfg_a), len(airif.antennas(cfg_a))
    frame = n_fft * n_act
    period = block.period_clocks(cfg_a)
    assert replay.burst_samples(cfg_a) <= replay.STORE_DEPTH[tb.num_antennas], "A does not fit the store"
    tb.log.info("N=%d CP=%d mask 0x%x R=%d: replay frame %d clocks, symbol period %d, REPLAY_TIMEOUT %d", n_fft, cfg_a["cp_len"],
                cfg_a["ant_mask"], cfg_a["sample_period"], frame, period, timeout)
    tb.scoreboard = PartialScoreboard(tb.log, modelled=[0, 1], skip_aborts=True)
    await hm_regs.write(tb, "REPLAY_TIMEOUT", timeout)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_BURST_ABORT)

    # Store A, then send the live burst B of the same geometry right behind it
    closed = []
    cocotb.start_soon(last_burst_after_abort(tb, 0, closed))
    await block.configure(tb, cfg_a)
    stream_a, offset_a = block.queue(tb, cfg_a, [block.scenario(cfg_a, tb)], lead=tracking.lead_vectors(cfg_a), tail=40)
    board = tb.scoreboard
    board.by_id[0], board.next_burst = board.expected[0], 1
    await block.configure_after(tb, cfg_b, stream_a, offset_a)
    stream_b, offset_b = block.queue(tb, cfg_b, [block.scenario(cfg_b, tb)], lead=60)
    board.by_id[1], board.next_burst = board.expected[1], 2
    await tb.drain_inputs()
    start_b = offset_b + stream_b.bursts[0].start
    clocks = tb.taps.vector_clock
    training_end = clocks[start_b + 2 * n_fft - 1]
    last_b = clocks[block.last_useful_vector(cfg_b, start_b, live_symbols - 1)]

    # Wait for B's records and A's last or abort record
    limit = 20 * (cfg_a["num_symbols"] + live_symbols) * period + 80_000
    waited = 0
    while waited < limit:
        records = tb.decoder.records
        done_b = sum(1 for r in records if r.header["burst_id"] == 1 and not r.header["abort"]) >= live_symbols
        done_a = any(r.header["burst_id"] == 0 and (r.header["abort"] or r.header["last"]) for r in records)
        if done_a and done_b:
            break
        await ClockCycles(dut.clk, 200)
        waited += 200
    await ClockCycles(dut.clk, 400)
    irq = int(dut.irq.value)
    pending = await hm_regs.read(tb, "IRQ_STATUS")
    tb.assert_clean(allow_missing=True)
    block.check_delivery(tb)

    # Log the idle runs of the reader before B's frames and beside them
    probe = tb.probe
    assert probe is not None, "hm_top has no hm_replay instance"
    replay_takes = set(probe.takes)
    ces1_b = next((c for c in requests.events["request"] if c >= training_end and c not in replay_takes), None)
    beside = [c for c in probe.takes if ces1_b is not None and c >= ces1_b]
    ahead = [c for c in probe.takes if ces1_b is None or c < ces1_b]
    tb.log.info("replay takes %d (%d before B's CES1 request at clock %s), aborts at %s, B's samples from clock %d to %d",
                len(probe.takes), len(ahead), ces1_b, probe.aborts, clocks[start_b], last_b)
    tb.log.info("idle runs before B's CES1: %s", idle_runs(ahead, frame))
    tb.log.info("idle runs beside B: %s", idle_runs(ahead[-1:] + beside, frame))
    if timeout == 0:
        assert not probe.aborts and len(probe.takes) == 2 + cfg_a["num_symbols"], "the replay did not finish with the timeout off"
        return

    # Check the abort in the clock after the T-th idle clock of the reader, beside B's live frames
    assert len(probe.aborts) == 1, f"{len(probe.aborts)} replay aborts, one expected"
    abort = probe.aborts[0]
    takes = [c for c in probe.takes if c < abort]
    assert len(probe.takes) == len(takes), "a replay frame was taken after the abort"
    assert takes, "no replay frame was taken before the abort"
    expected = takes[-1] + frame + timeout + 1
    tb.log.info("replay: %d frames taken, the last at %d, abort at %d, expected %d", len(takes), takes[-1], abort, expected)
    assert abort == expected, f"abort at clock {abort}, expected {expected}"
    assert ces1_b is not None and ces1_b < abort <= last_b, \
        f"the abort at clock {abort} is not beside B's frames (CES1 request {ces1_b}, last sample {last_b})"

    # Check that A closes with one abort record after the record of the last data frame taken
    last_valid = len(takes) - 3
    records_a = block.burst_records(tb, 0)
    whole = [r.header["symbol"] for r in records_a if not r.header["abort"]]
    aborts = [r.header for r in records_a if r.header["abort"]]
    tb.log.info("A: records of symbols %s, abort records %s", whole, aborts)
    tb.log.info("records (burst, symbol, abort, clock): %s", [(r.header["burst_id"], r.header["symbol"], r.header["abort"],
                                                              round(r.time_ns / 10)) for r in tb.decoder.records])
    assert len(aborts) == 1 and records_a[-1].header["abort"], f"A has {len(aborts)} abort records, last record {records_a[-1].header}"
    none_valid = int(last_valid < 0)
    header = aborts[0]
    assert whole == list(range(last_valid + 1)), f"A's records {whole}, last data frame taken {last_valid}"
    assert (header["none_valid"], header["symbol"], header["last"], header["tag"]) == (none_valid, max(last_valid, 0), 1, cfg_a["tag"]), \
        f"abort header {header}"

    # Check that B leaves whole, in order, equal to the model and on time
    records_b = block.burst_records(tb, 1)
    symbols_b = [r.header["symbol"] for r in records_b]
    assert symbols_b == list(range(live_symbols)) and not any(r.header["abort"] for r in records_b), f"B's records {symbols_b}"
    bound = 2 * block.period_clocks(cfg_b) + block.LATENCY_MARGIN
    latencies = [tb.taps.record_end[(1, d)] - clocks[block.last_useful_vector(cfg_b, start_b, d)] for d in range(live_symbols)]
    tb.log.info("B: latencies %s, bound %d; %d records compared with the model", latencies, bound, tb.scoreboard.model_checked)
    assert tb.scoreboard.model_checked == live_symbols + last_valid + 1, f"{tb.scoreboard.model_checked} records compared with the model"
    assert max(latencies) <= bound, f"B's symbol {int(np.argmax(latencies))} took {max(latencies)} clocks, bound {bound}"

    # Check cause, counters, interrupt and the last-burst registers, which show A until B closes
    assert closed, "A left no abort record"
    ident, result, b_closed = closed[0]
    assert not b_closed, "B closed before the last-burst registers were read after A's abort record"
    tb.log.info("between A's abort record and B's last record: LB_ID 0x%08x, LB_RESULT 0x%08x", ident, result)
    seen = (ident & 0xFF, ident >> 16 & 0xFF, result & 0x3FF, result >> 16 & 7, result >> 21 & 1)
    assert seen == (0, cfg_a["tag"], last_valid + 1, CAUSE_REPLAY_TIMEOUT, 1), \
        f"LB_ID 0x{ident:08x}, LB_RESULT 0x{result:08x} for A (id, tag, symbols, cause, done {seen})"
    dropped = cfg_a["num_symbols"] - (last_valid + 1)
    await block.check_counters(tb, CNT_BURSTS=2, CNT_MISSING_LOCKS=0, CNT_ABORTS=1, CNT_DROPPED_SYMBOLS=dropped, CNT_OVERFLOWS=0,
                               CNT_REPLAY_TIMEOUTS=1)
    await block.check_last_burst(tb, live_symbols, 0, 0)
    tb.log.info("IRQ_STATUS 0x%03x, irq %d", pending, irq)
    assert pending & IRQ_BURST_ABORT and irq, f"IRQ_STATUS 0x{pending:x}, irq {irq}"


# Block reset in mid-traffic, then traffic from the first cycle


def first_transfer_pacing(ready, period):
    """Offer the first sample until the port takes it, then one sample every `period` clocks."""
    while not int(ready.value):
        yield False
    while True:
        for _ in range(period - 1):
            yield True
        yield False


async def hold_reset(tb, clocks=8):
    """Assert rst_n alone, drop what the sources hold, and check that no port takes or offers a transfer meanwhile."""
    dut = tb.dut
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    for source in tb.sources:
        source.clear()
    busy = []
    for _ in range(clocks):
        await RisingEdge(dut.clk)
        await ReadOnly()
        ready = [int(getattr(dut, f"s_ant{a}_tready").value) for a in range(tb.num_antennas)]
        if any(ready) or int(dut.m_llr_tvalid.value) or int(dut.pready.value):
            busy.append((ready, int(dut.m_llr_tvalid.value), int(dut.pready.value)))
    assert not busy, f"ports active in rst_n (s_ant_tready, m_llr_tvalid, pready): {busy[:3]}"


async def access_first_ready_cycle(tb, name, data=None):
    """Drive one APB access by hand with its setup phase in the first cycle in which pready is high."""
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


async def first_transfers(tb):
    """Clocks after release of the first s_ant_tready and of each antenna's first transfer."""
    dut = tb.dut
    ready_at = None
    taken = [None] * tb.num_antennas
    for clock in range(1, 64):
        await RisingEdge(dut.clk)
        for a in range(tb.num_antennas):
            ready = int(getattr(dut, f"s_ant{a}_tready").value)
            if ready and ready_at is None:
                ready_at = clock
            if ready and int(getattr(dut, f"s_ant{a}_tvalid").value) and taken[a] is None:
                taken[a] = clock
        if all(t is not None for t in taken):
            break
    return ready_at, taken


async def release_into_traffic(tb, epsilon, old_tags):
    """Release rst_n, enable the block in the first APB cycle and offer a burst of the reset set from the first cycle."""
    dut = tb.dut
    cfg = hm_regs.default_config(BUILD)
    n_fft = airif.fft_size(cfg)
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=30.0)], tb.num_antennas, tb.rng,
                                   lead=2 * n_fft + 600, tail=200)
    before = len(tb.decoder.records)
    tb.scoreboard = Scoreboard(tb.log)
    tb.reset_model(cfg)
    for a, source in enumerate(tb.sources[: tb.num_antennas]):
        source.set_pause_generator(first_transfer_pacing(getattr(dut, f"s_ant{a}_tready"), cfg["sample_period"]))
    probe = latency.Probe(dut, tb.num_antennas)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    watch = cocotb.start_soon(first_transfers(tb))
    cocotb.start_soon(probe.run())
    tb.send(stream.re, stream.im)
    tb.scoreboard.expect(ExpectedBurst(cfg, stream.bursts[0].burst))

    # ENABLE is cleared by rst_n, so the first access sets it again
    _, error, ready = await access_first_ready_cycle(tb, "CTRL", hm_regs.CTRL_ENABLE)
    ready_at, taken = await watch
    tb.log.info("after release: CTRL write pslverr %d pready %d, s_ant_tready high from clock %s, first transfers at clocks %s",
                error, ready, ready_at, taken)
    assert (error, ready) == (0, 1), "the write in the first APB cycle after rst_n failed"
    assert ready_at is not None and all(t == ready_at for t in taken), \
        f"first transfers at clocks {taken}, s_ant_tready high from clock {ready_at}"
    ctrl = await hm_regs.read(tb, "CTRL")
    assert ctrl & hm_regs.CTRL_ENABLE, f"CTRL reads 0x{ctrl:x} after the write of ENABLE"

    # Check that the burst leaves whole as burst 0, bit-exact and with its start counted from the first sample
    run = tb.stream.run
    admitted = [t for t in run.bursts if t.admitted]
    assert len(admitted) == 1, f"the model admits {len(admitted)} bursts after release"
    await tb.drain_inputs()
    symbols = cfg["num_symbols"]
    period = (n_fft + cfg["cp_len"]) * cfg["sample_period"]
    await tb.wait_records(before + symbols, 4 * period * (symbols + 8) + 20_000)
    await ClockCycles(dut.clk, 200)
    tb.assert_clean()
    fresh = tb.decoder.records[before:]
    tb.log.info("%d records after release, %d compared with the model, %d cut records dropped by the decoder", len(fresh),
                tb.scoreboard.model_checked, tb.decoder.cut)
    assert tb.scoreboard.model_checked == symbols, f"{tb.scoreboard.model_checked} of {symbols} records compared with the model"
    stale = [r.header for r in fresh if r.header["tag"] in old_tags or r.header["burst_id"] != 0]
    assert not stale, f"records from before the reset left after it: {stale[:3]}"
    start = await hm_regs.read(tb, "LB_START")
    ident = await hm_regs.read(tb, "LB_ID")
    tb.log.info("LB_ID 0x%08x, LB_START %d, model start %d", ident, start, admitted[0].start)
    assert ident & hm_regs.LB_VALID and ident & 0xFF == 0, f"LB_ID 0x{ident:08x} after the first burst"
    assert start == admitted[0].start, f"LB_START {start}, the model's start {admitted[0].start}, so a sample was lost or added"
    await block.check_counters(tb, CNT_BURSTS=1, CNT_MISSING_LOCKS=0, CNT_ABORTS=0, CNT_DROPPED_SYMBOLS=0, CNT_OVERFLOWS=0,
                               CNT_REPLAY_TIMEOUTS=0)

    # Check every data symbol against 2(N + CP)R + 600, counting vectors from the release
    start = stream.bursts[0].start
    bound = 2 * period + latency.LATENCY_MARGIN
    latencies = [probe.record_end[(0, d)] - probe.vector_clock[symbol_end(start, cfg, d)] for d in range(symbols)]
    tb.log.info("latencies after release %s, bound %d", latencies, bound)
    assert max(latencies) <= bound, f"symbol {int(np.argmax(latencies))} took {max(latencies)} clocks, bound {bound}"


@cocotb.test()
async def rst_n_during_replay_then_traffic(dut):
    """rst_n inside a replayed record, then an APB write and a burst from the first cycle after reset ends."""
    tb = await block.bench(dut, seed=97, watchdog_cycles=300_000)
    cfg = block.block_config(7, 16, 0x3, 12, 0x6C)
    await block.configure(tb, cfg)
    block.queue(tb, cfg, [block.scenario(cfg, tb)], lead=tracking.lead_vectors(cfg))

    # Wait for a few replayed records, then for a beat inside the next one
    limit = tb.stream.vectors * cfg["sample_period"] + 40 * block.period_clocks(cfg)
    waited = 0
    while len(tb.decoder.records) < 4 and waited < limit:
        await ClockCycles(dut.clk, 16)
        waited += 16
    inside = False
    for _ in range(4 * block.period_clocks(cfg)):
        await RisingEdge(dut.clk)
        if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value) and not int(dut.m_llr_tuser.value) \
                and not int(dut.m_llr_tlast.value):
            inside = True
            break
    assert tb.probe is not None, "hm_top has no hm_replay instance"
    free, pending = await tb.probe.status()
    await tb.probe.pause()
    tb.log.info("rst_n after %d replayed records, inside a record %s, store_free %d, replay_pending %d", len(tb.decoder.records),
                inside, free, pending)
    assert inside and pending and len(tb.decoder.records) >= 4, "no replayed record was leaving, so rst_n did not fall inside a replay"
    earlier = tb.scoreboard.errors
    assert not earlier, f"scoreboard errors before the reset: {earlier[0]}"

    await hold_reset(tb)
    await release_into_traffic(tb, epsilon=-17.4, old_tags={cfg["tag"]})
    tb.probe.resume()
    free, pending = await tb.probe.status()
    tb.log.info("after the burst: store_free %d, replay_pending %d, replay aborts %d", free, pending, len(tb.probe.aborts))
    assert (free, pending) == (replay.STORE_DEPTH[tb.num_antennas], 0), "the store kept an entry through rst_n"
    assert tb.decoder.cut == 1, f"{tb.decoder.cut} cut records, the one that rst_n cut expected"
    assert not tb.probe.aborts, "rst_n made the replay abort"


@cocotb.test()
async def rst_n_during_preemption_then_traffic(dut):
    """rst_n while a new burst preempts an old one, then an APB write and a burst from the first cycle after reset ends."""
    tb = Testbench(dut, build=BUILD, seed=99)
    await tb.start()
    probe = latency.Probe(dut, tb.num_antennas)
    cocotb.start_soon(probe.run())
    cfg = latency.widest_config(7, 8, 12)
    cfg["tag"] = 0x6E
    assert await hm_regs.configure(tb, cfg) == 0, "the set was rejected"
    tb.stream.activations = tb.stream.activations[-1:]

    # Start burst Y inside data symbol 5 of burst X, so that its lock cuts X to five symbols
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    one = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=9.3, snr_db=30.0)], tb.num_antennas, tb.rng, lead=2 * n_fft + 600, tail=0)
    two = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=-12.6, snr_db=30.0)], tb.num_antennas, tb.rng, lead=0, tail=600)
    cut = one.bursts[0].start + 2 * n_fft + 7 * (n_fft + cp) + 37
    re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
    im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
    tb.send(re, im)
    for placed in (one.bursts[0], two.bursts[0]):
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    admitted = [t for t in tb.stream.run.bursts if t.admitted]
    assert len(admitted) == 2 and admitted[0].kept == 5, \
        f"the model admits {len(admitted)} bursts and keeps {admitted[0].kept if admitted else None} symbols of the first"

    # Reset a few clocks after Y is admitted, while X's cut and Y's first frames are under way
    delay = int(os.environ.get("HM_RESET_DELAY", "3"))
    while len(probe.events["burst"]) < 2:
        await RisingEdge(dut.clk)
        assert tb.watchdog.failed is None, tb.watchdog.failed
    if delay:
        await ClockCycles(dut.clk, delay)
    records = [r.header for r in tb.decoder.records]
    tb.log.info("rst_n %d clocks after Y's admission at clock %d, records so far %s", delay, probe.events["burst"][1],
                [(h["burst_id"], h["symbol"], h["abort"]) for h in records])
    assert not any(h["abort"] for h in records), "X's abort record left before the reset, so the preemption had ended"
    earlier = tb.scoreboard.errors
    assert not earlier, f"scoreboard errors before the reset: {earlier[0]}"

    await hold_reset(tb)
    await release_into_traffic(tb, epsilon=21.1, old_tags={cfg["tag"]})
