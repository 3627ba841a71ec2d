"""Top-level tests of burst onsets in narrow bands and right after the previous burst."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles
from cocotb.utils import get_sim_time

import hm_regs
from hm_env import CLOCK_NS, Scoreboard, Testbench
from hm_model import airif, channel, receiver, stimulus
from holdoff_tests import DeferredScoreboard

BUILD = int(os.environ.get("HM_BUILD", "0"))
SNR_DB = float(os.environ.get("HM_SNR", "35"))
TAG = 0x3A

# Clocks after which a cocotb test fails, whatever it waits for
CYCLE_LIMIT = 20_000_000

# Clocks between two reads of LB_ID, and between two progress lines
POLL_CLOCKS = 256
PROGRESS_CLOCKS = 100_000

# Noise after the last burst, and beyond the detector's blind time before the first
TAIL_VECTORS = 600
LEAD_VECTORS = 600

# Timing error that the acquisition target allows
START_TOLERANCE = 2

# Hold after which the reference rule of the stimulus check settles, in vectors
HOLD_VECTORS = 16


def env_int(name, default):
    return int(os.environ.get(name, default), 0)


def env_ints(name, default):
    return [int(v) for v in os.environ.get(name, default).split(",") if v]


def onset_config():
    """The set of the case, from the HM_* variables of the pytest node."""
    n_fft = 1 << env_int("HM_FFT_LOG2", "11")
    return airif.make_config(
        tag=TAG,
        fft_log2=env_int("HM_FFT_LOG2", "11"),
        cp_len=env_int("HM_CP", str(n_fft // 8)),
        sample_period=env_int("HM_PERIOD", "4"),
        ant_mask=env_int("HM_ANT_MASK", "0xF" if BUILD == 0 else "0x3"),
        occ_half=env_int("HM_HALF", "32"),
        pilot_bin=env_ints("HM_PILOTS", "-32,31"),
        modulation=airif.QPSK,
        block_mode=0,
        smooth_span=1,
        track_period=4,
        num_symbols=env_int("HM_SYMBOLS", "2"),
        acq_window=env_int("HM_WINDOW", "16"),
        det_plateau=16,
        det_threshold=0x4000,
    )


def burst_gaps(cfg, count, rng):
    """Noise vectors before every burst after the first: one symbol period, or drawn from HM_GAPS = lo,hi."""
    spec = os.environ.get("HM_GAPS", "symbol")
    if spec == "symbol":
        return [airif.fft_size(cfg) + cfg["cp_len"]] * (count - 1)
    low, high = (int(v) for v in spec.split(","))
    return [int(rng.integers(low, high + 1)) for _ in range(count - 1)]


def onset_stream(cfg, count, seed, num_antennas):
    """ADC codes of `count` bursts, offset 0 for the first and random over the guaranteed range after it.

    Returns the stream and the gaps. Every gap's noise belongs to the burst
    after it, as in stimulus.burst_stream, so a gap of 0 puts a burst's first
    sample on the vector after the last sample of the burst before.
    """
    rng = np.random.default_rng(seed)
    gaps = burst_gaps(cfg, count, rng)
    lead = 2 * airif.fft_size(cfg) + LEAD_VECTORS
    pieces = [[] for _ in range(num_antennas)]
    placed = []
    cursor = 0
    for number in range(count):
        offset = 0.0 if number == 0 else stimulus.random_offset(cfg, rng)
        scenario = channel.Scenario(epsilon=offset, snr_db=SNR_DB)
        burst = airif.build_burst(cfg, rng)
        before = lead if number == 0 else gaps[number - 1]
        after = TAIL_VECTORS if number == count - 1 else 0
        samples = channel.receive(burst, scenario, num_antennas, rng, lead=before, tail=after)
        for a in range(num_antennas):
            pieces[a].append(samples[a])
        placed.append(stimulus.PlacedBurst(burst, scenario, cursor + before))
        cursor += len(samples[0])
    re, im = zip(*(channel.adc(np.concatenate(p)) for p in pieces))
    return stimulus.Stream(list(re), list(im), placed), gaps


def onset_trains(cfg, count, seeds, num_antennas):
    """One train of `count` bursts per seed, each as onset_stream builds it for that seed, sent one after another.

    A train repeats the one of the same seed sent alone, with its own lead
    of 2N + 600 noise vectors after the tail of the train before.
    """
    re = [[] for _ in range(num_antennas)]
    im = [[] for _ in range(num_antennas)]
    placed, gaps, cursor = [], [], 0
    for seed in seeds:
        train, train_gaps = onset_stream(cfg, count, seed, num_antennas)
        for a in range(num_antennas):
            re[a].append(train.re[a])
            im[a].append(train.im[a])
        placed += [stimulus.PlacedBurst(p.burst, p.scenario, cursor + p.start) for p in train.bursts]
        gaps += ["lead"] + train_gaps
        cursor += train.length
    joined = stimulus.Stream([np.concatenate(x) for x in re], [np.concatenate(x) for x in im], placed)
    return joined, gaps


def clock_now():
    return int(get_sim_time("ns")) // CLOCK_NS


def hold_rule_errors(cfg, stream, hold=HOLD_VECTORS, gated=False):
    """Coarse-start error of every burst under an older peak rule, None where it raises no candidate.

    This is a check of the stimulus and not a model of hm_detect. It keeps
    the peak rule of the detector before its peak quantity was replaced, so
    every case stays a hard onset for that rule whatever the Detector section
    now specifies. The rule is formed in floating point on the raw ADC codes
    without the DC removal of hm_ingress. P and E are the window sums of the
    reduced samples at lag N and the metric is 4 |P|^2 / E^2. The peak
    quantity is S(t) = |P(t)|^2 + |P(t-1)|^2 + |P(t-2)|^2, and a vector takes
    the peak only when its S exceeds the peak's S by more than 1/N. The
    candidate is raised once run >= L and no vector has taken the peak for
    `hold` vectors, or when the metric falls below the threshold after a
    plateau of L vectors or more.

    With `gated` the candidate also waits until the gate sum D, the sum of
    f |p| - 4 Re(c p*) from the peak on, is zero or more, and while D < 0 a
    dip below the threshold that stays at or above the arm level keeps the
    plateau open. p is P scaled to 16 bits by the leading zeros of E, and |p|
    is taken as max + min / 2. With a hold of max(16, N/16) vectors this is
    the gated candidate rule. With the default hold of 16 vectors and no
    gate the rule does not wait for the apex at all. A case whose bursts
    the rule times all inside the window tests no hard onset for it.
    """
    n_fft = airif.fft_size(cfg)
    antennas = airif.antennas(cfg)
    reduced = np.array([np.clip((stream.re[a] + 8) >> 4, -127, 127) + 1j * np.clip((stream.im[a] + 8) >> 4, -127, 127)
                        for a in antennas])
    count = reduced.shape[1]

    # Form the terms, the window sums, the metric and S
    terms = np.zeros(count, dtype=complex)
    energy_terms = np.zeros(count)
    terms[n_fft:] = np.sum(reduced[:, :-n_fft] * np.conj(reduced[:, n_fft:]), axis=0)
    energy_terms[n_fft:] = np.sum(np.abs(reduced[:, :-n_fft]) ** 2 + np.abs(reduced[:, n_fft:]) ** 2, axis=0)

    def window(values):
        total = np.cumsum(values)
        return total - np.concatenate([np.zeros(n_fft, dtype=values.dtype), total[:-n_fft]])

    p = window(terms)
    e = window(energy_terms)
    level = np.where(e > 0, 4 * np.abs(p) ** 2 / np.maximum(e, 1) ** 2, 0.0)
    a = np.abs(p) ** 2
    s = a.copy()
    s[1:] += a[:-1]
    s[2:] += a[:-2]

    # Form the gate terms with p scaled as a 16-bit word
    scale = np.where(e > 0, 2.0 ** (16 - np.floor(np.log2(np.maximum(e, 1))) - 1), 0.0)
    scaled = p * scale
    m = np.maximum(np.abs(scaled.real), np.abs(scaled.imag)) + np.minimum(np.abs(scaled.real), np.abs(scaled.imag)) / 2
    gate = energy_terms * m - 4 * (terms.real * scaled.real + terms.imag * scaled.imag)

    # Run the plateau logic
    threshold = cfg["det_threshold"] / 65536
    length = 4 * cfg["det_plateau"]
    mode, run, since, bar, best, total = "raised", 0, 0, 0.0, 0, 0.0
    coarse = []
    for t in range(2 * n_fft + 1, count):
        if mode == "idle":
            if level[t] >= threshold:
                mode, run, since, best, bar, total = "above", 1, 0, t, s[t] * (1 + 1 / n_fft), gate[t]
        elif mode == "above":
            if level[t] >= threshold:
                run += 1
                if s[t] > bar:
                    best, since, bar, total = t, 0, s[t] * (1 + 1 / n_fft), gate[t]
                else:
                    since += 1
                    total += gate[t]
                if run >= length and since >= hold and (total >= 0 or not gated):
                    mode = "raised"
                    coarse.append(best - 2 * n_fft)
            elif run >= length:
                total += gate[t]
                if total >= 0 or not gated:
                    mode = "raised"
                    coarse.append(best - 2 * n_fft)
                elif level[t] < threshold / 2:
                    mode = "idle"
            else:
                mode = "idle"
        elif level[t] < threshold / 2:
            mode = "idle"

    # Take the first candidate that lies near each burst's start
    errors = []
    for placed in stream.bursts:
        near = [c - placed.start for c in coarse if -2 * n_fft <= c - placed.start <= n_fft]
        errors.append(near[0] if near else None)
    return errors


class CloseWatch:
    """The last-burst registers of every burst, read by polling LB_ID while the bursts close."""

    def __init__(self, tb):
        self.tb = tb
        self.closed = {}
        self.last = None
        self.changed_between_reads = 0
        self.report_at = PROGRESS_CLOCKS

    async def poll(self):
        tb = self.tb
        ident = await hm_regs.read(tb, "LB_ID")
        if not ident & hm_regs.LB_VALID or ident == self.last:
            return
        start = await hm_regs.read(tb, "LB_START")
        coarse = await hm_regs.read(tb, "LB_COARSE")
        freq = await hm_regs.read(tb, "LB_FREQ")
        result = await hm_regs.read(tb, "LB_RESULT")

        # Read LB_ID again, because the five registers must describe one burst
        if await hm_regs.read(tb, "LB_ID") != ident:
            self.changed_between_reads += 1
            return
        self.last = ident
        burst_id = hm_regs.field(ident, 0, 8)
        values = {
            "tag": hm_regs.field(ident, 16, 8),
            "start": hm_regs.field(start, 0, 24),
            "coarse": coarse - (1 << 32) if coarse >> 31 else coarse,
            "freq": freq - (1 << 32) if freq >> 31 else freq,
            "symbols": hm_regs.field(result, 0, 10),
            "cause": hm_regs.field(result, 16, 3),
            "done": hm_regs.field(result, 21, 1),
            "snr": hm_regs.field(result, 24, 8),
        }
        if burst_id in self.closed:
            if self.closed[burst_id] != values:
                tb.log.error("burst id %d closed again with %s after %s", burst_id, values, self.closed[burst_id])
                self.closed[burst_id]["again"] = values
            return
        self.closed[burst_id] = values
        tb.log.info("burst id %d closed by clock %d: LB_START %d, coarse %d, frequency word %d, %d symbols, cause %d",
                    burst_id, clock_now(), values["start"], values["coarse"], values["freq"], values["symbols"], values["cause"])

    async def run(self):
        while True:
            await ClockCycles(self.tb.dut.clk, POLL_CLOCKS)
            await self.poll()
            if clock_now() >= self.report_at:
                self.report_at += PROGRESS_CLOCKS
                self.tb.log.info("clock %d: %d records, %d bursts closed", clock_now(), len(self.tb.decoder.records),
                                 len(self.closed))


async def counters(tb):
    names = ("CNT_BURSTS", "CNT_MISSING_LOCKS", "CNT_FALSE_ALARMS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS")
    return {name: await hm_regs.read(tb, name) for name in names}


def match_bursts(cfg, stream, closed):
    """Sent burst of every closed burst id, by its LB_START, or None when no burst starts within N/2."""
    half = airif.fft_size(cfg) // 2
    owner = {}
    for burst_id, values in closed.items():
        distance = [abs(values["start"] - placed.start) for placed in stream.bursts]
        nearest = int(np.argmin(distance))
        owner[burst_id] = nearest if distance[nearest] <= half else None
    return owner


def check_burst(cfg, number, placed, ids, closed, records):
    """Rule failures of one sent burst: one admission, its start, its last-burst registers and its records."""
    label = f"burst {number} at vector {placed.start}"
    if not ids:
        return [f"{label} was not admitted"]
    if len(ids) > 1:
        return [f"{label} was admitted {len(ids)} times, as burst ids {ids}"]
    burst_id = ids[0]
    values = closed[burst_id]
    problems = []
    error = values["start"] - placed.start
    if abs(error) > START_TOLERANCE:
        problems.append(f"{label}: LB_START {values['start']}, {error:+d} vectors off")
    if (values["symbols"], values["cause"], values["done"], values["tag"]) != (cfg["num_symbols"], 0, 1, cfg["tag"]):
        problems.append(f"{label}: last-burst registers {values}")

    # Check the records of the burst id against the sent bits
    bits_per_point = airif.BITS_PER_SYMBOL[cfg["modulation"]]
    beats = len(airif.data_subcarriers(cfg))
    mine = [r for r in records if r.header["burst_id"] == burst_id]
    symbols = [r.header["symbol"] for r in mine]
    if any(r.header["abort"] for r in mine) or symbols != list(range(cfg["num_symbols"])):
        problems.append(f"{label}: records {[(r.header['symbol'], r.header['abort']) for r in mine]}")
    wrong = 0
    for record in mine:
        header = record.header
        if header["abort"] or header["symbol"] >= cfg["num_symbols"]:
            continue
        if header["tag"] != cfg["tag"] or header["first"] != (header["symbol"] == 0) or \
                header["last"] != (header["symbol"] == cfg["num_symbols"] - 1):
            problems.append(f"{label} symbol {header['symbol']}: header {header}")
        if record.llr.shape[0] != beats:
            problems.append(f"{label} symbol {header['symbol']}: {record.llr.shape[0]} beats, expected {beats}")
            continue
        sent = placed.burst.bits[header["symbol"]].reshape(-1, bits_per_point)
        wrong += int(np.count_nonzero((record.llr[:, :bits_per_point] < 0).astype(np.int64) != sent))
    if wrong:
        problems.append(f"{label}: {wrong} bit errors")
    return problems


def compare_model(tb, cfg, closed):
    """Differences between the records and last-burst registers and the bit-exact model."""
    re, im = tb.stream.samples()

    # Drop the reset set, which the commit replaced before the first vector
    activations = tb.stream.activations
    activations = [item for item, later in zip(activations, activations[1:] + [(None, None)]) if later[0] != item[0]]
    run = receiver.run_stream(re, im, activations, receiver.Options(num_antennas=tb.num_antennas))
    admitted = [trace for trace in run.bursts if trace.admitted]
    tb.log.info("model admits %d bursts with starts %s", len(admitted), [trace.start for trace in admitted])
    board = Scoreboard(tb.log, hard_decisions=False)
    board.set_model(run)
    for record in tb.decoder.records:
        board.check_model(record)
    board.finish()
    for trace in admitted:
        values = closed.get(trace.burst_id)
        if values is None:
            continue
        seen = (values["start"], values["coarse"], values["freq"])
        want = (trace.start, trace.acq.coarse_offset, trace.freq)
        if seen != want:
            board.errors.append(f"burst id {trace.burst_id}: start, coarse offset, frequency word {seen}, model {want}")
    tb.log.info("%d records compared with the model, %d differences", board.model_checked, len(board.errors))
    return board.errors


@cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_NS, timeout_unit="ns")
async def burst_onset(dut):
    """HM_BURSTS bursts per HM_SEED at HM_SNR dB: each admitted once, timed within 2 and delivered with no bit error."""
    seeds = env_ints("HM_SEED", "1")
    per_train = env_int("HM_BURSTS", "3")
    count = per_train * len(seeds)
    rule = os.environ.get("HM_RULE", "hold")
    tb = Testbench(dut, build=BUILD, seed=seeds[0], watchdog_cycles=400_000)
    bit_exact = tb.bit_exact
    tb.bit_exact = False
    tb.scoreboard = DeferredScoreboard(tb.log)
    await tb.start()
    cfg = onset_config()
    n_fft = airif.fft_size(cfg)
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"set rejected with reason {status}"
    tb.set_pacing(cfg["sample_period"])

    # Build the stream and check that the older peak rule misplaces a burst of it
    stream, gaps = onset_trains(cfg, per_train, seeds, tb.num_antennas)
    window = cfg["acq_window"] // 2 - 1
    if rule == "gated":
        errors = hold_rule_errors(cfg, stream, hold=max(HOLD_VECTORS, n_fft // 16), gated=True)
        rule_name = f"gated {max(HOLD_VECTORS, n_fft // 16)}-vector hold rule"
    else:
        errors = hold_rule_errors(cfg, stream)
        rule_name = f"{HOLD_VECTORS}-vector hold rule"
    tb.log.info("N=%d CP=%d H=%d pilots %s mask 0x%x R=%d S=%d W=%d, %.1f dB, seeds %s, %d bursts at %s, gaps %s, %d vectors",
                n_fft, cfg["cp_len"], cfg["occ_half"], cfg["pilot_bin"], cfg["ant_mask"], cfg["sample_period"],
                cfg["num_symbols"], cfg["acq_window"], SNR_DB, seeds, count, [p.start for p in stream.bursts], gaps,
                stream.length)
    tb.log.info("offsets %s", [round(p.scenario.epsilon, 3) for p in stream.bursts])
    tb.log.info("coarse-start errors under the %s %s, window +-%d", rule_name, errors, window)
    early = [number for number, error in enumerate(errors) if error is None or abs(error) > window]
    assert early, f"case not reached: the {rule_name} times every burst of this stimulus inside the window"

    # Send the bursts and read every burst's registers as it closes
    before = await counters(tb)
    watch = CloseWatch(tb)
    cocotb.start_soon(watch.run())
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    tb.log.info("last sample sent by clock %d", clock_now())
    budget = 3 * (n_fft + cfg["cp_len"]) * cfg["sample_period"] + 40_000
    for _ in range(budget // 1000):
        closed = {r.header["burst_id"] for r in tb.decoder.records if r.header["last"]}
        if len(closed) >= count or tb.watchdog.failed:
            break
        await ClockCycles(dut.clk, 1000)
    await ClockCycles(dut.clk, 2000)
    await watch.poll()
    after = await counters(tb)
    delta = {name: after[name] - before[name] for name in after}
    records = tb.decoder.records
    tb.log.info("counters %s, %d records, burst ids %s", delta, len(records), sorted({r.header["burst_id"] for r in records}))

    # Check every sent burst and every admission
    problems = []
    owner = match_bursts(cfg, stream, watch.closed)
    for number, placed in enumerate(stream.bursts):
        ids = sorted(burst_id for burst_id, match in owner.items() if match == number)
        found = check_burst(cfg, number, placed, ids, watch.closed, records)
        tb.log.info("burst %d (gap %s, rule error %s): ids %s, %s", number, gaps[number], errors[number], ids,
                    "; ".join(found) or "received whole")
        problems += found
    strays = sorted(burst_id for burst_id, match in owner.items() if match is None)
    if strays:
        problems.append(f"burst ids {strays} start near no sent burst: {[watch.closed[b]['start'] for b in strays]}")
    unseen = sorted({r.header["burst_id"] for r in records} - set(watch.closed))
    if unseen:
        problems.append(f"records of burst ids {unseen}, whose last-burst registers were never seen")
    if delta["CNT_BURSTS"] != count or delta["CNT_MISSING_LOCKS"] or delta["CNT_ABORTS"] or delta["CNT_DROPPED_SYMBOLS"]:
        problems.append(f"counters {delta} for {count} bursts")
    if tb.decoder.cut or tb.decoder.orphan_beats:
        problems.append(f"{tb.decoder.cut} cut records, {tb.decoder.orphan_beats} beats outside a record")
    if watch.changed_between_reads:
        tb.log.info("LB_ID changed %d times between two reads of one poll", watch.changed_between_reads)

    # Compare with the bit-exact model where the run asks for it
    differences = compare_model(tb, cfg, watch.closed) if bit_exact else []
    if not bit_exact:
        tb.log.info("model comparison off (HM_BIT_EXACT=0)")
    tb.log.info("%d rule failures, %d differences from the model", len(problems), len(differences))
    for text in problems + differences[:8]:
        tb.log.error("%s", text)
    assert tb.watchdog.failed is None, tb.watchdog.failed
    assert not problems, f"{len(problems)} rule failures: {'; '.join(problems[:4])}"
    assert not differences, f"{len(differences)} differences from the model, first: {differences[0]}"
