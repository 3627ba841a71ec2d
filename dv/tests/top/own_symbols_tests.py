"""Top-level tests of narrow bands at the dispersive-channel settings."""

import os
from dataclasses import dataclass

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
from hm_env import CLOCK_NS, LLR_LANES, ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus

BUILD = int(os.environ.get("HM_BUILD", "0"))

# Clocks after which a cocotb test fails, whatever it waits for
CYCLE_LIMIT = 40_000_000

# Detector and lock settings of a dispersive channel (Acquisition section)
DET_THRESHOLD = 0x2000
DET_PLATEAU = 16
ACQ_LOCK = 0x2000

SNR_LOW_DB = 25.0
SNR_HIGH_DB = 60.0
TAIL_VECTORS = 600

# Pilot pairs of the four-tap cases, from band edge to band edge at H = 32
TAPS_PILOTS = {2: [-32, 31], 4: [-32, -11, 10, 31]}

# Share of wrong hard decisions in one burst of the four-tap cases that still counts as the burst's own
# records. The channel's fades cost some bits at 15 dB, and records of the wrong samples get about half.
TAPS_BIT_ERROR_LIMIT = 0.15

# Distance of LB_START from the sent start that still counts as the burst's own start. A four-tap burst
# can lock on its last path, 12 samples late, or a few vectors early when its first path is weak.
START_TOLERANCE = 8
TAPS_START_TOLERANCE = 16

PROGRESS_CLOCKS = 100_000

COUNTERS = (
    "CNT_BURSTS",
    "CNT_FALSE_ALARMS",
    "CNT_MISSING_LOCKS",
    "CNT_ABORTS",
    "CNT_DROPPED_SYMBOLS",
    "CNT_OVERFLOWS",
    "CNT_COHERENCE_FAILS",
    "CNT_CHEST_ERRORS",
)

CAUSES = {0: "none", 1: "preemption", 2: "overflow", 3: "antennas", 4: "timeout", 5: "replay timeout", 6: "coherence"}


def own_test():
    return cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_NS, timeout_unit="ns")


def narrow_config(seed):
    """N = 128, CP = 16, H = 32 with two pairs within three bins of the band edges, drawn from `seed`."""
    rng = np.random.default_rng([seed, 0x50])
    lower = -32 + int(rng.integers(0, 3))
    upper = 31 - int(rng.integers(0, 3))
    return airif.make_config(tag=0x62, fft_log2=7, cp_len=16, occ_half=32, pilot_bin=[lower, upper],
                             modulation=airif.QPSK, smooth_span=1, num_symbols=6, det_threshold=DET_THRESHOLD,
                             det_plateau=DET_PLATEAU, ant_mask=0xF if BUILD == 0 else 0x3)


def taps_config(pairs):
    """N = 512, CP = 64, H = 32 with two or four pilot pairs from band edge to band edge."""
    bins = TAPS_PILOTS[pairs]
    return airif.make_config(tag=0x63, fft_log2=9, cp_len=64, occ_half=32, pilot_bin=bins, modulation=airif.QPSK,
                             smooth_span=1, num_symbols=6, det_threshold=DET_THRESHOLD, det_plateau=DET_PLATEAU,
                             ant_mask=0xF if BUILD == 0 else 0x3)


def awgn_draw(cfg):
    """Scenario of one burst: offset over the guaranteed range and AWGN between 25 and 60 dB."""
    def draw(rng):
        return channel.Scenario(epsilon=stimulus.random_offset(cfg, rng),
                                snr_db=float(rng.uniform(SNR_LOW_DB, SNR_HIGH_DB)))
    return draw


def taps_draw(cfg, snr_db):
    """Scenario of one burst: offset over the guaranteed range, the four-tap channel and AWGN at `snr_db`."""
    def draw(rng):
        return channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=snr_db, multipath=True)
    return draw


def taps_salt(pairs, snr_db):
    """Generator words that keep the four-tap trains apart from the AWGN trains and from each other."""
    return (0x7A9, pairs, int(round(10 * snr_db)))


@dataclass
class Sent:
    index: int
    burst: airif.Burst
    scenario: channel.Scenario
    start: int


def noise(count, scenario, num_antennas, rng):
    """Gap noise at the level that channel.receive gives a burst's own gap."""
    level = 10.0 ** (-scenario.backoff_db / 20.0)
    return [channel.awgn(np.zeros(count, dtype=complex), scenario.snr_db, rng) * level for _ in range(num_antennas)]


def train(cfg, seed, first, count, num_antennas, gap, lead, draw, salt=()):
    """Bursts first to first + count - 1 of the train of `seed`, each drawn from its own generator.

    Every burst and the gap before it depend only on the seed, the salt and
    the burst's number, so a short run repeats a part of the full train
    sample for sample. Only the lead before the first burst and the tail are
    added.
    """
    pieces = [[] for _ in range(num_antennas)]
    sent = []
    cursor = 0
    for index in range(first, first + count):
        rng = np.random.default_rng([seed, index, *salt])
        scenario = draw(rng)
        burst = airif.build_burst(cfg, rng)
        rx = channel.receive(burst, scenario, num_antennas, rng, lead=gap)
        if index == first and lead > gap:
            extra = noise(lead - gap, scenario, num_antennas, np.random.default_rng([seed, index, *salt, 1]))
            rx = [np.concatenate([e, x]) for e, x in zip(extra, rx)]
        sent.append(Sent(index, burst, scenario, cursor + len(rx[0]) - len(burst.samples)))
        if index == first + count - 1:
            extra = noise(TAIL_VECTORS, scenario, num_antennas, np.random.default_rng([seed, index, *salt, 2]))
            rx = [np.concatenate([x, e]) for x, e in zip(rx, extra)]
        for a in range(num_antennas):
            pieces[a].append(rx[a])
        cursor += len(rx[0])
    re, im = [], []
    for a in range(num_antennas):
        r, i = channel.adc(np.concatenate(pieces[a]))
        re.append(r)
        im.append(i)
    return re, im, sent


class CloseLog:
    """Poll the last-burst registers and keep one entry per burst that closes."""

    def __init__(self, tb, place, bursts_before):
        self.tb = tb
        self.place = place
        self.entries = {}
        self.order = []
        self.missed = []
        self.last = None
        self.admitted = bursts_before
        self.running = True

    async def run(self):
        tb = self.tb
        report = 0
        while self.running:
            # Report progress every PROGRESS_CLOCKS
            clock = int(cocotb.utils.get_sim_time("ns") // CLOCK_NS)
            if clock >= report:
                tb.log.info("clock %d: %d records, %d admitted, %d closed", clock, len(tb.decoder.records),
                            self.admitted, len(self.entries))
                report = clock + PROGRESS_CLOCKS

            # Note every admission, so that the log orders it against the closes
            admitted = await hm_regs.read(tb, "CNT_BURSTS")
            if admitted != self.admitted:
                tb.log.info("CNT_BURSTS %d to %d", self.admitted, admitted)
                self.admitted = admitted

            ident = await hm_regs.read(tb, "LB_ID")
            number = hm_regs.field(ident, 0, 8)
            if ident & hm_regs.LB_VALID and number != self.last:
                start = await hm_regs.read(tb, "LB_START")
                result = await hm_regs.read(tb, "LB_RESULT")

                # Read again when another burst closed between the reads
                if await hm_regs.read(tb, "LB_ID") != ident:
                    continue
                if self.last is not None and number != (self.last + 1) & 0xFF:
                    self.missed.append((self.last + 1) & 0xFF)
                    tb.log.info("last-burst registers skipped from id %d to %d", self.last, number)
                self.last = number
                entry = {
                    "id": number,
                    "start": start & 0xFFFFFF,
                    "symbols": hm_regs.field(result, 0, 10),
                    "cause": hm_regs.field(result, 16, 3),
                    "snr": hm_regs.field(result, 24, 8),
                }
                entry["place"] = self.place(entry["start"])
                self.entries[number] = entry
                self.order.append(number)
                tb.log.info("closed burst id %d: start %d (%s), %d symbols, cause %d (%s), SNR code %d",
                            number, entry["start"], entry["place"][2], entry["symbols"], entry["cause"],
                            CAUSES.get(entry["cause"], "?"), entry["snr"])
            await ClockCycles(tb.dut.clk, 16)


def locate(sent, cfg, tolerance=START_TOLERANCE):
    """Function that names where a start time falls among the sent bursts."""
    n_fft = airif.fft_size(cfg)
    period = n_fft + cfg["cp_len"]

    def place(time):
        for item in reversed(sent):
            offset = time - item.start
            if offset < -tolerance:
                continue
            if abs(offset) <= tolerance:
                return item.index, True, f"burst {item.index} {offset:+d}"
            if offset < len(item.burst.samples):
                if offset < 2 * n_fft:
                    where = "training block"
                else:
                    symbol = (offset - 2 * n_fft) // period
                    where = f"CES{symbol + 1}" if symbol < 2 else f"data symbol {symbol - 2}"
                return item.index, False, f"inside burst {item.index} at +{offset}, {where}"
            return item.index, False, f"in the gap after burst {item.index} at +{offset}"
        return None, False, "before the first burst"

    return place


async def settle(tb, log, bursts_before, records, budget):
    """Wait for every record, or for every admitted burst to have closed, then 2,000 clocks more."""
    for _ in range(budget // 500):
        if len(tb.decoder.records) >= records or tb.watchdog.failed:
            break
        admitted = await hm_regs.read(tb, "CNT_BURSTS") - bursts_before
        if admitted and len(log.entries) >= admitted:
            break
        await ClockCycles(tb.dut.clk, 500)
    else:
        tb.log.info("records still missing after %d clocks", budget)
    await ClockCycles(tb.dut.clk, 2000)


async def counters(tb):
    return {name: await hm_regs.read(tb, name) for name in COUNTERS}


class Collector:
    """Scoreboard stand-in that leaves every check to the test."""

    errors = ()

    def check(self, record):
        pass

    def finish(self, allow_missing=False):
        return True


@dataclass
class TrainRun:
    cfg: dict
    sent: list
    log: CloseLog
    delta: dict
    records: list


async def send_train(dut, cfg, lock, seed, first, count, draw, salt=(), tolerance=START_TOLERANCE, ranked=True):
    """Commit `cfg`, program ACQ_LOCK, send the train and collect its records and last-burst entries.

    With `ranked` the scoreboard gives the burst ids to the sent bursts in
    order. Otherwise it only collects, because a burst that misses lock
    would shift that order.
    """
    tb = Testbench(dut, build=BUILD, seed=seed, watchdog_cycles=400_000)
    tb.bit_exact = False
    tb.scoreboard.hard_decisions = False
    await tb.start()

    # Commit the set and program the lock threshold
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"H = 32 set with pilots {cfg['pilot_bin']} rejected with reason {status}"
    await hm_regs.write(tb, "ACQ_LOCK", lock)
    value = await hm_regs.read(tb, "ACQ_LOCK")
    assert value == lock, f"ACQ_LOCK reads 0x{value:04x}"

    # Build the train
    n_fft = airif.fft_size(cfg)
    gap = 2 * (n_fft + cfg["cp_len"])
    lead = 2 * n_fft + 600
    re, im, sent = train(cfg, seed, first, count, tb.num_antennas, gap, lead, draw, salt)
    if ranked:
        for item in sent:
            tb.scoreboard.expect(ExpectedBurst(cfg, item.burst))
    else:
        tb.scoreboard = Collector()
    tb.log.info("seed %d, %s build: bursts %d to %d of N=%d CP=%d H=%d pilots %s QPSK S=%d span 1, gap %d, "
                "det_threshold 0x%04x, det_plateau %d, ACQ_LOCK 0x%04x, %d vectors",
                seed, "large" if BUILD == 0 else "small", first, first + count - 1, n_fft, cfg["cp_len"],
                cfg["occ_half"], cfg["pilot_bin"], cfg["num_symbols"], gap, DET_THRESHOLD, DET_PLATEAU, lock,
                len(re[0]))
    for item in sent:
        tb.log.info("burst %d: start %d, offset %+.3f, %.1f dB%s", item.index, item.start, item.scenario.epsilon,
                    item.scenario.snr_db, ", four-tap channel" if item.scenario.multipath else "")

    # Send it and follow the bursts as they close
    before = await counters(tb)
    first_record = len(tb.decoder.records)
    log = CloseLog(tb, locate(sent, cfg, tolerance), before["CNT_BURSTS"])
    poller = cocotb.start_soon(log.run())
    tb.send(re, im)
    await tb.drain_inputs()
    want = count * cfg["num_symbols"]
    burst_vectors = 2 * n_fft + (2 + cfg["num_symbols"]) * (n_fft + cfg["cp_len"])
    await settle(tb, log, before["CNT_BURSTS"], first_record + want, 4 * burst_vectors * cfg["sample_period"] + 40_000)
    log.running = False
    await poller
    got = len(tb.decoder.records) - first_record
    after = await counters(tb)
    delta = {name: after[name] - before[name] for name in COUNTERS}
    tb.log.info("received %d records for %d data symbols, counters %s", got, want, delta)
    if got < want:
        tb.log.info("the train did not deliver its %d records", want)
    return tb, TrainRun(cfg, sent, log, delta, tb.decoder.records[first_record:])


@own_test()
async def own_symbols(dut):
    """N = 128, H = 32, det_threshold and ACQ_LOCK 0x2000: every burst of the train admitted once and delivered whole."""
    seed = int(os.environ.get("HM_SEED", "1"))
    first = int(os.environ.get("HM_FIRST", "0"))
    count = int(os.environ.get("HM_BURSTS", "60"))
    cfg = narrow_config(seed)
    tb, run = await send_train(dut, cfg, ACQ_LOCK, seed, first, count, awgn_draw(cfg))
    sent, log, delta, records = run.sent, run.log, run.delta, run.records

    # Sort the records by burst id
    by_id = {}
    for record in records:
        by_id.setdefault(record.header["burst_id"], []).append(record)
    ids = list(by_id)

    # Map every burst id to a sent burst by its start, else by its rank
    owner = {}
    for number in ids:
        entry = log.entries.get(number)
        if entry is not None:
            index, own, _ = entry["place"]
            owner[number] = index if own else None
        elif len(ids) == count:
            owner[number] = first + ids.index(number)

    problems = []
    if delta["CNT_BURSTS"] != count:
        problems.append(f"CNT_BURSTS rose by {delta['CNT_BURSTS']} for {count} bursts")
    if len(ids) != count:
        problems.append(f"{len(ids)} burst ids in the records for {count} bursts")
    for name in ("CNT_ABORTS", "CNT_DROPPED_SYMBOLS", "CNT_OVERFLOWS", "CNT_COHERENCE_FAILS", "CNT_CHEST_ERRORS"):
        if delta[name]:
            problems.append(f"{name} rose by {delta[name]}")

    # Check the last-burst entries
    for number in log.order:
        entry = log.entries[number]
        if entry["cause"] or entry["symbols"] != cfg["num_symbols"] or not entry["place"][1]:
            problems.append(f"burst id {number} closed with {entry['symbols']} symbols, cause {entry['cause']} "
                            f"({CAUSES.get(entry['cause'], '?')}), start {entry['start']} {entry['place'][2]}")
    admitted = {}
    for entry in log.entries.values():
        index = entry["place"][0]
        admitted.setdefault(index, []).append(entry["id"])
    for index, numbers in sorted((k, v) for k, v in admitted.items() if k is not None and len(v) > 1):
        problems.append(f"burst {index} (start {sent[index - first].start}, "
                        f"{sent[index - first].scenario.snr_db:.1f} dB) admitted as ids {numbers}")
    if len(log.entries) != count:
        problems.append(f"{len(log.entries)} bursts closed in the last-burst registers, {count} sent")

    # Check every burst's records and hard decisions
    bits_per_point = airif.BITS_PER_SYMBOL[cfg["modulation"]]
    n_data = len(airif.data_subcarriers(cfg))
    errors, bits = 0, 0
    for number in ids:
        mine = by_id[number]
        aborts = [r for r in mine if r.header["abort"]]
        symbols = [r.header["symbol"] for r in mine if not r.header["abort"]]
        if aborts:
            head = aborts[0].header
            problems.append(f"burst id {number}: abort record, last valid {head['symbol']}, "
                            f"none valid {head['none_valid']}, after symbols {symbols}")
        if symbols != list(range(cfg["num_symbols"])):
            problems.append(f"burst id {number}: data symbols {symbols}")
        index = owner.get(number)
        if index is None:
            continue
        item = sent[index - first]
        for record in mine:
            header = record.header
            if header["abort"] or header["symbol"] >= cfg["num_symbols"]:
                continue
            if header["tag"] != cfg["tag"] or record.llr.shape != (n_data, LLR_LANES):
                problems.append(f"burst id {number} symbol {header['symbol']}: tag 0x{header['tag']:02x}, "
                                f"{record.llr.shape[0]} beats")
                continue
            sent_bits = item.burst.bits[header["symbol"]].reshape(-1, bits_per_point)
            wrong = int(np.count_nonzero((record.llr[:, :bits_per_point] < 0).astype(np.int64) != sent_bits))
            errors += wrong
            bits += sent_bits.size
            if wrong:
                problems.append(f"burst id {number} (burst {index}) symbol {header['symbol']}: {wrong} bit errors")
    tb.log.info("%d bit errors in %d bits, %d burst ids, false alarms %d, missing locks %d",
                errors, bits, len(ids), delta["CNT_FALSE_ALARMS"], delta["CNT_MISSING_LOCKS"])
    if tb.decoder.cut:
        problems.append(f"{tb.decoder.cut} records cut at the output")

    for text in problems:
        tb.log.error("%s", text)
    tb.log.info("%d bursts, %d problems", count, len(problems))
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
    tb.assert_clean()


@own_test()
async def own_symbols_taps(dut):
    """N = 512, H = 32 in the four-tap channel: every burst that is admitted at its own start is delivered whole."""
    seed = int(os.environ.get("HM_SEED", "1"))
    first = int(os.environ.get("HM_FIRST", "0"))
    count = int(os.environ.get("HM_BURSTS", "20"))
    lock = int(os.environ.get("HM_LOCK", str(ACQ_LOCK)), 0)
    snr_db = float(os.environ.get("HM_SNR", "20"))
    pairs = int(os.environ.get("HM_PAIRS", "4"))
    cfg = taps_config(pairs)
    tb, run = await send_train(dut, cfg, lock, seed, first, count, taps_draw(cfg, snr_db), taps_salt(pairs, snr_db),
                               TAPS_START_TOLERANCE, ranked=False)
    sent, log, delta, records = run.sent, run.log, run.delta, run.records
    symbols_per_burst = cfg["num_symbols"]
    n_fft = airif.fft_size(cfg)
    span = 2 * n_fft + (2 + symbols_per_burst) * (n_fft + cfg["cp_len"])

    # Sort the records by burst id
    by_id = {}
    for record in records:
        by_id.setdefault(record.header["burst_id"], []).append(record)

    problems = []
    if tb.watchdog.failed:
        problems.append(tb.watchdog.failed)
    for number in log.missed:
        problems.append(f"burst id {number} closed unseen between two polls of the last-burst registers")
    if delta["CNT_BURSTS"] != len(log.entries):
        problems.append(f"CNT_BURSTS rose by {delta['CNT_BURSTS']}, {len(log.entries)} bursts closed")
    for number in by_id:
        if number not in log.entries:
            problems.append(f"burst id {number} left records but never closed in the last-burst registers")
    for name in ("CNT_OVERFLOWS", "CNT_CHEST_ERRORS"):
        if delta[name]:
            problems.append(f"{name} rose by {delta[name]}")

    # Split the closed bursts into sent bursts admitted at their own start and other locks
    genuine = {}
    others = []
    for number in log.order:
        entry = log.entries[number]
        index, own, _ = entry["place"]
        if own:
            genuine.setdefault(index, []).append(entry)
        else:
            others.append(entry)
    for index, entries in sorted(genuine.items()):
        if len(entries) > 1:
            problems.append(f"burst {index} admitted as ids {[e['id'] for e in entries]}")

    # Check that no other lock starting inside a burst admitted at its own start is admitted
    for entry in others:
        index = entry["place"][0]
        inside = index in genuine and entry["start"] - sent[index - first].start < span
        kind = "admitted inside that burst" if inside else "false lock outside every admitted burst"
        tb.log.info("burst id %d: %s, %s, %d symbols, cause %d (%s)", entry["id"], entry["place"][2], kind,
                    entry["symbols"], entry["cause"], CAUSES.get(entry["cause"], "?"))
        if inside:
            problems.append(f"burst id {entry['id']} admitted with its start {entry['place'][2]}, a burst admitted "
                            f"as id {genuine[index][0]['id']}")
    missing = [item.index for item in sent if item.index not in genuine]
    tb.log.info("%d of %d bursts admitted at their own start, not admitted: %s, other locks: %d",
                len(genuine), count, missing, len(others))
    if len(genuine) < -(-3 * count // 4):
        problems.append(f"only {len(genuine)} of {count} bursts admitted at their own start")

    # Check that the cuts the counters give are those of the closed bursts
    cut = [e for e in log.entries.values() if e["cause"]]
    dropped = sum(symbols_per_burst - e["symbols"] for e in cut)
    if delta["CNT_ABORTS"] != len(cut) or delta["CNT_DROPPED_SYMBOLS"] != dropped:
        problems.append(f"CNT_ABORTS rose by {delta['CNT_ABORTS']} and CNT_DROPPED_SYMBOLS by "
                        f"{delta['CNT_DROPPED_SYMBOLS']} for {len(cut)} cut bursts that dropped {dropped} symbols")

    # Check the entry and the records of every burst admitted at its own start
    bits_per_point = airif.BITS_PER_SYMBOL[cfg["modulation"]]
    n_data = len(airif.data_subcarriers(cfg))
    errors, bits = 0, 0
    for index, entries in sorted(genuine.items()):
        entry = entries[0]
        number = entry["id"]
        item = sent[index - first]
        if entry["cause"] or entry["symbols"] != symbols_per_burst:
            problems.append(f"burst id {number} ({entry['place'][2]}) closed with {entry['symbols']} symbols, "
                            f"cause {entry['cause']} ({CAUSES.get(entry['cause'], '?')})")
        mine = by_id.get(number, [])
        aborts = [r for r in mine if r.header["abort"]]
        symbols = [r.header["symbol"] for r in mine if not r.header["abort"]]
        if aborts:
            head = aborts[0].header
            problems.append(f"burst id {number}: abort record, last valid {head['symbol']}, "
                            f"none valid {head['none_valid']}, after symbols {symbols}")
        if symbols != list(range(symbols_per_burst)):
            problems.append(f"burst id {number}: data symbols {symbols}")
        wrong_in_burst, bits_in_burst = 0, 0
        for record in mine:
            header = record.header
            if header["abort"] or header["symbol"] >= symbols_per_burst:
                continue
            flags = (header["first"], header["last"]) == (header["symbol"] == 0, header["symbol"] == symbols_per_burst - 1)
            if header["tag"] != cfg["tag"] or record.llr.shape != (n_data, LLR_LANES) or not flags:
                problems.append(f"burst id {number} symbol {header['symbol']}: tag 0x{header['tag']:02x}, "
                                f"{record.llr.shape[0]} beats, first {header['first']}, last {header['last']}")
                continue
            sent_bits = item.burst.bits[header["symbol"]].reshape(-1, bits_per_point)
            wrong_in_burst += int(np.count_nonzero((record.llr[:, :bits_per_point] < 0).astype(np.int64) != sent_bits))
            bits_in_burst += sent_bits.size
        errors += wrong_in_burst
        bits += bits_in_burst
        if bits_in_burst and wrong_in_burst > TAPS_BIT_ERROR_LIMIT * bits_in_burst:
            problems.append(f"burst id {number} (burst {index}): {wrong_in_burst} bit errors in {bits_in_burst} bits")
    tb.log.info("%d bit errors in %d bits of the bursts admitted at their own start, false alarms %d, missing locks %d, "
                "coherence failures %d", errors, bits, delta["CNT_FALSE_ALARMS"], delta["CNT_MISSING_LOCKS"],
                delta["CNT_COHERENCE_FAILS"])
    if tb.decoder.cut:
        tb.log.info("%d records cut at the output", tb.decoder.cut)
    if tb.decoder.orphan_beats:
        problems.append(f"{tb.decoder.orphan_beats} LLR beats outside any record")

    for text in problems:
        tb.log.error("%s", text)
    tb.log.info("%d bursts, %d problems", count, len(problems))
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"
