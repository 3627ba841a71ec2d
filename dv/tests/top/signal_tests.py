"""Top-level tests of bit errors and the SNR code on hard cases of the air interface."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
from hm_env import CLOCK_NS, ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus

BUILD = int(os.environ.get("HM_BUILD", "0"))

# Clocks after which a cocotb test fails, whatever it waits for
CYCLE_LIMIT = 40_000_000

# Allowed distance of a burst's mean SNR code from the combined SNR of the stimulus
SNR_TOLERANCE_DB = 3.0
SNR_STEP_DB = 0.25


def env_int(name, default):
    return int(os.environ.get(name, default))


def env_float(name, default):
    value = os.environ.get(name, default)
    return None if value in (None, "", "none") else float(value)


def env_ints(name, default):
    return [int(v) for v in os.environ.get(name, default).split(",") if v]


def signal_test():
    return cocotb.test(timeout_time=CYCLE_LIMIT * CLOCK_NS, timeout_unit="ns")


async def bench(dut, seed):
    """Testbench that checks hard decisions only, with no bit-exact model run."""
    tb = Testbench(dut, build=BUILD, seed=seed, watchdog_cycles=400_000)
    tb.bit_exact = False
    await tb.start()
    return tb


def lead_vectors(cfg):
    """Noise ahead of the first burst, past the detector's blind time after reset."""
    return 2 * airif.fft_size(cfg) + 600


def burst_vectors(cfg):
    n_fft = airif.fft_size(cfg)
    return 2 * n_fft + (2 + cfg["num_symbols"]) * (n_fft + cfg["cp_len"])


async def commit(tb, cfg):
    status = await hm_regs.configure(tb, cfg)
    assert status == 0, f"set 0x{cfg['tag']:02x} rejected with reason {status}"


async def receive(tb, cfg, scenarios, gap, lead=None):
    """Send bursts of one set and wait for their records; return the stream and the first new record."""
    first = len(tb.decoder.records)
    lead = lead_vectors(cfg) if lead is None else lead
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=gap, lead=lead)
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    count = cfg["num_symbols"] * len(scenarios)
    tb.log.info("sending %d bursts of N=%d CP=%d H=%d %s S=%d span %d, %d vectors",
                len(scenarios), airif.fft_size(cfg), cfg["cp_len"], cfg["occ_half"],
                airif.MODULATION_NAMES[cfg["modulation"]], cfg["num_symbols"], cfg["smooth_span"], stream.length)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    budget = 4 * burst_vectors(cfg) * cfg["sample_period"] + 40_000
    got = await tb.wait_records(first + count, budget) - first
    await ClockCycles(tb.dut.clk, 200)
    tb.log.info("received %d of %d records", got, count)
    return stream, first


class BitCount:
    """Hard-decision errors of the records against the sent bits, by burst, symbol and subcarrier."""

    def __init__(self, cfg, stream, records):
        self.cfg = cfg
        self.subcarriers = airif.data_subcarriers(cfg)
        self.bits_per_point = airif.BITS_PER_SYMBOL[cfg["modulation"]]
        self.errors = 0
        self.bits = 0
        self.by_burst = {}
        self.by_symbol = {}
        self.by_subcarrier = {}
        self.snr = {}
        self.aborts = []
        order = []
        for record in records:
            header = record.header
            if header["burst_id"] not in order:
                order.append(header["burst_id"])
            number = order.index(header["burst_id"])
            if header["abort"]:
                self.aborts.append(header)
                continue
            self.snr.setdefault(number, []).append(header["snr"])
            if number >= len(stream.bursts) or header["symbol"] >= len(stream.bursts[number].burst.bits):
                continue
            sent = stream.bursts[number].burst.bits[header["symbol"]].reshape(-1, self.bits_per_point)
            if record.llr.shape[0] != sent.shape[0]:
                continue
            wrong = (record.llr[:, : self.bits_per_point] < 0).astype(np.int64) != sent
            per_point = np.count_nonzero(wrong, axis=1)
            count = int(per_point.sum())
            self.errors += count
            self.bits += sent.size
            self.by_burst[number] = self.by_burst.get(number, 0) + count
            self.by_symbol[header["symbol"]] = self.by_symbol.get(header["symbol"], 0) + count
            for k, n in zip(self.subcarriers[per_point > 0], per_point[per_point > 0]):
                self.by_subcarrier[int(k)] = self.by_subcarrier.get(int(k), 0) + int(n)
        self.burst_ids = order

    def summary(self):
        bad = sorted(self.by_subcarrier)
        symbols = sorted(s for s, n in self.by_symbol.items() if n)
        text = f"{self.errors} bit errors in {self.bits} bits, by burst {[self.by_burst.get(b, 0) for b in range(len(self.by_burst))]}"
        if bad:
            text += f", on subcarriers {bad[:24]}{' ...' if len(bad) > 24 else ''}, first wrong symbol {symbols[0]}"
        return text


def combined_snr_db(cfg, snr_db):
    """SNR of one combined subcarrier for `snr_db` per antenna and sample, ideal MRC on a flat channel."""
    n_fft = airif.fft_size(cfg)
    return snr_db + 10 * np.log10(n_fft / (2 * cfg["occ_half"])) + 10 * np.log10(len(airif.antennas(cfg)))


def check_snr(tb, count, cfg, snr_db, failures, label):
    """Compare the mean SNR code of every burst with the combined SNR of the stimulus."""
    ideal = combined_snr_db(cfg, snr_db)
    for number, codes in sorted(count.snr.items()):
        mean = SNR_STEP_DB * float(np.mean(codes))
        tb.log.info("%s burst %d: SNR codes %s, mean %.2f dB, stimulus %.2f dB", label, number, codes, mean, ideal)
        if abs(mean - ideal) > SNR_TOLERANCE_DB:
            failures.append(f"{label} burst {number}: mean SNR code {mean:.2f} dB, stimulus {ideal:.2f} dB")


# Channel-estimate smoothing at the band edges and beside DC

SMOOTH_SNR_DB = 45.0
SMOOTH_OFFSET = 0.1
SMOOTH_GAP = 100
RESET_PILOTS = [-43, -15, 14, 42]

# Pairs on the first and last occupied subcarriers and on both sides of DC
EDGE_PILOTS = [-52, -2, 1, 51]


def smoothing_config(span, modulation, pilots, tag):
    return airif.make_config(
        tag=tag,
        fft_log2=7,
        cp_len=16,
        occ_half=52,
        pilot_bin=pilots,
        modulation=modulation,
        smooth_span=span,
        num_symbols=8,
        ant_mask=0xF if BUILD == 0 else 0x3,
    )


@signal_test()
async def smoothing_band_edges(dut):
    """Spans HM_SPANS at N = 128, 0.1 subcarrier offset: no bit error, and the SNR code of the stimulus."""
    tb = await bench(dut, seed=401)
    modulation = env_int("HM_MODULATION", airif.QAM64)
    spans = env_ints("HM_SPANS", "3,5,7")
    pilots = EDGE_PILOTS if os.environ.get("HM_PILOTS") == "edge" else RESET_PILOTS
    levels = [SMOOTH_SNR_DB, 36.0] if pilots == EDGE_PILOTS else [SMOOTH_SNR_DB]
    cases = [(span, modulation, pilots, snr_db) for span in spans for snr_db in levels]
    failures = []
    for number, (span, modulation, pilots, snr_db) in enumerate(cases):
        cfg = smoothing_config(span, modulation, pilots, tag=0x40 + number)
        label = f"span {span} {airif.MODULATION_NAMES[modulation]} pilots {pilots} {snr_db:.0f} dB"
        await commit(tb, cfg)
        scenarios = [channel.Scenario(epsilon=SMOOTH_OFFSET, snr_db=snr_db) for _ in range(2)]
        stream, first = await receive(tb, cfg, scenarios, gap=SMOOTH_GAP)
        count = BitCount(cfg, stream, tb.decoder.records[first:])
        tb.log.info("%s: %s", label, count.summary())
        if count.errors or count.bits != 2 * cfg["num_symbols"] * len(count.subcarriers) * count.bits_per_point:
            failures.append(f"{label}: {count.summary()}")
        check_snr(tb, count, cfg, snr_db, failures, label)
    tb.log.info("%d failures in %d cases", len(failures), len(cases))
    tb.assert_clean()
    assert not failures, f"{len(failures)} failures, first: {failures[0]}"


# Pilot pairs on both band edges with 256-QAM at high SNR

EDGE_256_PILOTS = [-36, 35]

# Signal level below ADC full scale, 2 dB above the channel's default, so that the ADC rounding leaves more SNR
EDGE_256_BACKOFF_DB = 10.0


@signal_test()
async def edge_pilots_256qam(dut):
    """N = 128, CP = 17, H = 36, pairs at -36 and 35, 256-QAM, span 1: no bit error at 64 dB or without noise."""
    mask = env_int("HM_ANT_MASK", 0xF)
    snr_db = env_float("HM_SNR", None)
    seeds = env_ints("HM_SEEDS", "501,502,503")
    bursts = env_int("HM_BURSTS", 4)
    backoff = env_float("HM_BACKOFF", EDGE_256_BACKOFF_DB)
    gap = env_int("HM_GAP", 2 * 128 + 600)
    tb = await bench(dut, seed=seeds[0])
    cfg = airif.make_config(tag=0x50, fft_log2=7, cp_len=17, occ_half=36, pilot_bin=EDGE_256_PILOTS,
                            modulation=airif.QAM256, smooth_span=1, num_symbols=8, ant_mask=mask)
    await commit(tb, cfg)
    failures, total, bits = [], 0, 0
    for seed in seeds:
        tb.rng = np.random.default_rng(seed)
        offsets = [float(v) for v in os.environ.get("HM_OFFSETS", "").split(",") if v]
        offsets = offsets or [stimulus.random_offset(cfg, tb.rng) for _ in range(bursts)]
        scenarios = [channel.Scenario(epsilon=offset, snr_db=snr_db, backoff_db=backoff) for offset in offsets]
        stream, first = await receive(tb, cfg, scenarios, gap=gap)
        count = BitCount(cfg, stream, tb.decoder.records[first:])
        offsets = ", ".join(f"{scenario.epsilon:+.3f}" for scenario in scenarios)
        tb.log.info("seed %d, offsets %s: %s", seed, offsets, count.summary())
        tb.log.info("mean SNR code by burst: %s", [round(float(np.mean(codes)), 1) for _, codes in sorted(count.snr.items())])
        total += count.errors
        bits += count.bits
        if count.errors or count.bits != len(scenarios) * cfg["num_symbols"] * len(count.subcarriers) * 8:
            failures.append(f"seed {seed}: {count.summary()}")
    noise = "no noise" if snr_db is None else f"{snr_db:.0f} dB"
    tb.log.info("mask 0x%x, %s: %d bit errors in %d bits over %d seeds", mask, noise, total, bits, len(seeds))
    tb.assert_clean()
    assert not failures, f"{len(failures)} of {len(seeds)} seeds failed, first: {failures[0]}"


# Narrow occupied bands at the smallest half-width that the validator accepts

NARROW_SNR_DB = 35.0
NARROW_BURSTS = 10


def narrow_config(half, pilots, tag):
    return airif.make_config(tag=tag, fft_log2=7, cp_len=16, occ_half=half, pilot_bin=pilots,
                             modulation=airif.QPSK, smooth_span=1, num_symbols=6, ant_mask=0xF if BUILD == 0 else 0x3)


async def counters(tb, names):
    return {name: await hm_regs.read(tb, name) for name in names}


@signal_test()
async def narrow_band_bursts(dut):
    """N = 128, H = HM_HALF with HM_PILOTS: a rejected set keeps the old one, an accepted one delivers every burst once and whole."""
    half = env_int("HM_HALF", 4)
    pilots = [int(v) for v in os.environ.get("HM_PILOTS", "3,-4").split(",")]
    accept = os.environ.get("HM_MUST_ACCEPT", "") == "1"
    tb = await bench(dut, seed=600 + half)

    # Commit the old set, then the narrow one
    old = narrow_config(52, RESET_PILOTS, tag=0x60)
    await commit(tb, old)
    slot = hm_regs.field(await hm_regs.read(tb, "STATUS"), 12, 2)
    cfg = narrow_config(half, pilots, tag=0x61)
    reason = await hm_regs.configure(tb, cfg)
    status = await hm_regs.read(tb, "STATUS")
    tb.log.info("H=%d P=%d pilots %s: reason %d, STATUS 0x%08x", half, len(pilots), pilots, reason, status)

    if reason:
        assert not accept, f"H={half} pilots {pilots} rejected with reason {reason}, but the validation rule accepts it"
        assert hm_regs.field(status, 2, 2) == hm_regs.RESULT_REJECTED, f"STATUS 0x{status:08x} after a rejection"
        assert hm_regs.field(status, 12, 2) == slot, f"active slot moved from {slot} after a rejection"
        rejects = await hm_regs.read(tb, "CNT_REJECTS")
        irq = await hm_regs.read(tb, "IRQ_STATUS")
        assert rejects == 1, f"CNT_REJECTS reads {rejects}"
        assert irq & 2, f"COMMIT_REJECTED not set, IRQ_STATUS 0x{irq:03x}"

        # Send the old set's burst, which must run whole under the old tag
        stream, first = await receive(tb, old, [channel.Scenario(epsilon=0.3, snr_db=NARROW_SNR_DB)], gap=0)
        count = BitCount(old, stream, tb.decoder.records[first:])
        tags = {r.header["tag"] for r in tb.decoder.records[first:]}
        tb.log.info("old set after the rejection: tags %s, %s", tags, count.summary())
        tb.assert_clean()
        assert tags == {old["tag"]}, f"records carry tags {tags}, old set 0x{old['tag']:02x}"
        assert count.errors == 0, count.summary()
        return

    # Send bursts two symbol lengths apart and count admissions
    before = await counters(tb, ("CNT_BURSTS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS"))
    gap = 2 * (airif.fft_size(cfg) + cfg["cp_len"])
    scenarios = [channel.Scenario(epsilon=float(tb.rng.uniform(-2, 2)), snr_db=NARROW_SNR_DB) for _ in range(NARROW_BURSTS)]
    stream, first = await receive(tb, cfg, scenarios, gap=gap)
    after = await counters(tb, ("CNT_BURSTS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS"))
    delta = {name: after[name] - before[name] for name in after}
    records = tb.decoder.records[first:]
    count = BitCount(cfg, stream, records)
    symbols = {}
    for record in records:
        if not record.header["abort"]:
            symbols.setdefault(record.header["burst_id"], []).append(record.header["symbol"])
    short = {b: len(s) for b, s in symbols.items() if sorted(s) != list(range(cfg["num_symbols"]))}
    tb.log.info("H=%d: %d bursts sent, counters %s, %d burst ids, %d abort records, cut or short ids %s, %s",
                half, NARROW_BURSTS, delta, len(count.burst_ids), len(count.aborts), short, count.summary())
    problems = []
    if delta["CNT_BURSTS"] != NARROW_BURSTS or len(count.burst_ids) != NARROW_BURSTS:
        problems.append(f"{delta['CNT_BURSTS']} admissions and {len(count.burst_ids)} burst ids for {NARROW_BURSTS} bursts")
    if delta["CNT_ABORTS"] or count.aborts:
        problems.append(f"{delta['CNT_ABORTS']} cuts, {delta['CNT_DROPPED_SYMBOLS']} symbols dropped, {len(count.aborts)} abort records")
    if short:
        problems.append(f"burst ids {sorted(short)} not delivered whole")
    if count.errors:
        problems.append(count.summary())
    assert not problems, "; ".join(problems)
    tb.assert_clean()


# Sampling clock offset on wide bands

DRIFT_SNR_DB = 35.0

# Pilot maps: a, four pairs off the centre; b, two pairs at each band edge
DRIFT_MAPS = {
    ("a", 11): (895, [-850, -653, -438, 331], airif.QAM16),
    ("a", 9): (223, [-211, -162, -109, 82], airif.QAM16),
    ("b", 11): (895, [-895, -850, 849, 894], airif.QPSK),
    ("b", 9): (223, [-223, -212, 211, 222], airif.QPSK),
}


@signal_test()
async def sample_clock_drift(dut):
    """Sample clocks HM_PPM apart, map HM_MAP at N = 2^HM_FFT_LOG2, CP = N/8, 35 dB: no bit error."""
    fft_log2 = env_int("HM_FFT_LOG2", 9)
    pilot_map = os.environ.get("HM_MAP", "a")
    ppm = env_float("HM_PPM", 20.0)
    symbols = env_int("HM_SYMBOLS", 40)
    tb = await bench(dut, seed=700 + fft_log2)
    half, pilots, modulation = DRIFT_MAPS[(pilot_map, fft_log2)]
    n_fft = 1 << fft_log2
    cfg = airif.make_config(tag=0x70, fft_log2=fft_log2, cp_len=n_fft // 8, occ_half=half, pilot_bin=pilots,
                            modulation=modulation, smooth_span=1, num_symbols=symbols, det_plateau=min(32, n_fft // 16),
                            ant_mask=0xF if BUILD == 0 else 0x3)
    await commit(tb, cfg)
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=DRIFT_SNR_DB, ppm=ppm)
    stream, first = await receive(tb, cfg, [scenario], gap=0)
    count = BitCount(cfg, stream, tb.decoder.records[first:])
    per_symbol = [count.by_symbol.get(d, 0) for d in range(symbols)]
    tb.log.info("map %s N=%d %+.0f ppm S=%d: %s", pilot_map, n_fft, ppm, symbols, count.summary())
    tb.log.info("errors by symbol: %s", per_symbol)
    tb.assert_clean()
    want = symbols * len(count.subcarriers) * count.bits_per_point
    assert count.bits == want, f"{count.bits} of {want} bits received"
    assert count.errors == 0, count.summary()
