"""Tests of hm_track against the reference of its specification."""

import math

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import track_ref
from chest_ref import seq_bit
from hm_model import track as track_model
from hm_structs import CFG, CORR, DESC, KIND_DATA, PILOT, Struct
from track_scene import Burst, spread_bins

CLOCK_NS = 10
LATENCY = 75
SPACING = 96
SETTLE = LATENCY + 20

UPD = Struct(("replay", 1), ("burst_id", 8), ("symbol", 10), ("delta", 32))
SHIFT = Struct(("replay", 1), ("burst_id", 8), ("symbol", 10), ("later", 1))


def pack_slots(bursts):
    """cfg_slots_i with the geometry and pilot map of each burst in its slot."""
    word = 0
    for burst in bursts:
        word |= CFG.pack(**burst.cfg()) << (CFG.width * burst.slot)
    return word


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.outputs = []
        self.updates = []
        self.shifts = []
        self.last_beat = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.pilot_valid_i.value = 0
        dut.pilot_desc_valid_i.value = 0
        dut.pilot_i.value = 0
        dut.pilot_desc_i.value = 0
        dut.cfg_slots_i.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())
        await self.reset()

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def monitor(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_i)
            self.clock += 1
            if dut.rst_ni.value != 1:
                continue
            corr_valid = int(dut.corr_valid_o.value)
            upd_valid = int(dut.upd_valid_o.value)
            shift_valid = int(dut.shift_valid_o.value)
            assert corr_valid or not (upd_valid or shift_valid), "order without a correction"
            if corr_valid:
                fields = CORR.unpack(int(dut.corr_o.value), signed=("cpe_cos", "cpe_sin", "slope"))
                self.outputs.append((self.clock, fields))
            if upd_valid:
                self.updates.append((self.clock, UPD.unpack(int(dut.upd_o.value), signed=("delta",))))
            if shift_valid:
                self.shifts.append((self.clock, SHIFT.unpack(int(dut.shift_o.value))))

    async def frame(self, pairs, desc, stop_after=None):
        """Send the pilot beats of one frame, one per clock; return the clock of the last."""
        dut = self.dut
        word = DESC.pack(kind=KIND_DATA, **desc)
        for index, ((lower_re, lower_im), (upper_re, upper_im)) in enumerate(pairs):
            if stop_after is not None and index == stop_after:
                break
            first = index == 0
            dut.pilot_valid_i.value = 1
            dut.pilot_i.value = PILOT.pack(first=first, last=index == len(pairs) - 1, pair=index,
                                           lower_re=lower_re, lower_im=lower_im,
                                           upper_re=upper_re, upper_im=upper_im)
            dut.pilot_desc_valid_i.value = int(first)
            dut.pilot_desc_i.value = word if first else 0
            await FallingEdge(dut.clk_i)
        self.last_beat = self.clock
        dut.pilot_valid_i.value = 0
        dut.pilot_desc_valid_i.value = 0
        return self.last_beat

    async def idle(self, cycles):
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)

    async def spaced(self, pairs, desc, gap):
        """Send a frame whose first beat is at least `gap` clocks after the previous last beat."""
        lead = self.last_beat + gap - 1 - self.clock
        if lead > 0:
            await self.idle(lead)
        return await self.frame(pairs, desc)


class Checker:
    """Reference of the tracker and the expected results in pilot order."""

    def __init__(self):
        self.tracker = track_ref.Tracker()
        self.expected = []

    def frame(self, pairs, desc, cfg):
        fields, update, shift, info = self.tracker.frame(pairs, desc, cfg)
        self.expected.append((fields, update, shift, info))
        return fields, update, shift, info

    def compare(self, bench, start=0, label=""):
        """Every result of the bench from index `start` on equals the reference, field by field."""
        got = bench.outputs[start:]
        want = self.expected[start:]
        assert len(got) == len(want), f"{label}: {len(got)} corrections for {len(want)} frames"
        updates = {(u["burst_id"], u["symbol"], clock): u for clock, u in bench.updates}
        shifts = {(s["burst_id"], s["symbol"], clock): s for clock, s in bench.shifts}
        sent_updates = 0
        sent_shifts = 0
        for (clock, fields), (expect, update, shift, _) in zip(got, want):
            assert fields == expect, f"{label}: symbol {expect['symbol']}: read {fields}, expected {expect}"
            seen_update = updates.get((fields["burst_id"], fields["symbol"] + 3, clock))
            seen_shift = shifts.get((fields["burst_id"], fields["symbol"] + 3, clock))
            if update is None:
                assert seen_update is None, f"{label}: symbol {expect['symbol']}: unexpected update"
            else:
                assert seen_update == update, f"{label}: symbol {expect['symbol']}: update {seen_update}, expected {update}"
                sent_updates += 1
            if shift is None:
                assert seen_shift is None, f"{label}: symbol {expect['symbol']}: unexpected shift"
            else:
                assert seen_shift == shift, f"{label}: symbol {expect['symbol']}: shift {seen_shift}, expected {shift}"
                sent_shifts += 1
        return sent_updates, sent_shifts


async def run_bursts(bench, checker, bursts, frames, gap=SPACING, rng=None, order=None):
    """Send frames of several bursts in the given order, closing each burst's loop."""
    bench.dut.cfg_slots_i.value = pack_slots(bursts)
    sequence = order if order is not None else [0] * frames
    for which in sequence:
        burst = bursts[which]
        pairs, desc = burst.next_frame()
        fields, update, shift, _ = checker.frame(pairs, desc, burst.cfg_ref())
        if update is not None or shift is not None:
            burst.order(update, shift)
        spacing = gap if rng is None else int(rng.integers(gap, gap + 120))
        await bench.spaced(pairs, desc, spacing)
    await bench.idle(SETTLE)


def make_pairs(rng, count, symbol, phase, snr_db, amplitude=9000.0):
    """Combined pilot values with per-pair gains, a common phase and noise."""
    polarity = -1 if seq_bit(symbol) else 1
    sigma = amplitude / math.sqrt(2 * 10 ** (snr_db / 10))
    pairs = []
    for _ in range(count):
        gain = amplitude * rng.uniform(0.5, 1.5) * np.exp(1j * phase)
        values = []
        for sign in (polarity, -polarity):
            z = sign * gain + sigma * (rng.standard_normal() + 1j * rng.standard_normal())
            values.append((clip(z.real), clip(z.imag)))
        pairs.append(tuple(values))
    return pairs


def clip(value):
    return int(max(-32768, min(32767, round(value))))


def plain_desc(symbol, burst=3, replay=0, step=1):
    """Descriptor of a frame of the plain geometry; `step` symbols lie between a context's frames."""
    return {"replay": replay, "burst_id": burst, "slot": 0, "symbol": symbol, "freq": 0,
            "first_time": 1000 + 576 * (symbol // step)}


PLAIN = Burst(np.random.default_rng(0), size=512, prefix=64, period=4, bins=spread_bins(512, 16))


@cocotb.test()
async def cpe_and_snr(dut):
    """Bit-exact phasor and SNR code for 1 to 16 pairs, latency and order."""
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([PLAIN])
    checker = Checker()
    rng = np.random.default_rng(3)
    sent = []
    for symbol in range(40):
        count = (1, 2, 4, 8, 16)[symbol % 5]
        phase = rng.uniform(-math.pi, math.pi)
        snr_db = rng.uniform(5.0, 40.0)
        pairs = make_pairs(rng, count, symbol, phase, snr_db)
        desc = plain_desc(symbol, replay=symbol % 2, step=2)
        _, _, _, info = checker.frame(pairs, desc, PLAIN.cfg_ref())
        last_clock = await bench.spaced(pairs, desc, SPACING)
        # Turn each pair by its table angle, so that only the CORDIC error is left
        sign = -1 if seq_bit(symbol) else 1
        turns = [track_ref.ramp_terms(info["ramp"], k)[0] for k in PLAIN.cfg_ref()["pilot_bin"][:count]]
        vector = sign * sum(complex(lr - ur, li - ui) * np.exp(-2j * math.pi * m / 2048)
                            for ((lr, li), (ur, ui)), m in zip(pairs, turns))
        sent.append((symbol, snr_db, count, last_clock, math.atan2(vector.imag, vector.real)))
    await bench.idle(SETTLE)
    checker.compare(bench, label="cpe")
    estimates = []
    for (symbol, snr_db, count, last_clock, exact), (clock, fields) in zip(sent, bench.outputs):
        assert clock - last_clock == LATENCY, f"symbol {symbol}: latency {clock - last_clock}"
        error = math.remainder(math.atan2(fields["cpe_sin"], fields["cpe_cos"]) + exact, 2 * math.pi)
        assert abs(error) < 2e-3, f"symbol {symbol}: phasor off by {error:.4f} rad"
        if count == 16:
            estimates.append(fields["snr"] / 4 - snr_db)
    print(f"latency {LATENCY} clocks, SNR error at 16 pairs {np.mean(estimates):+.2f} dB mean", flush=True)
    assert abs(np.mean(estimates)) < 1.5


@cocotb.test()
async def special_values(dut):
    """All-zero pilots, noise-free pilots and full-scale values."""
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([PLAIN])
    checker = Checker()
    cases = [
        ("zero", [((0, 0), (0, 0))] * 4, 0),
        ("noise free", [((12000, -5000), (-12000, 5000))] * 8, 1),
        ("full scale", [((32767, -32768), (-32768, 32767))] * 16, 4),
        ("anti", [((1000, 0), (1000, 0))] * 2, 5),
        ("cancelling pairs", [((600, 0), (-400, 0)), ((-500, 0), (500, 0))], 2),
        ("cancelling pairs, negative polarity", [((0, 700), (0, -300)), ((0, -500), (0, 500))], 6),
    ]
    for label, pairs, symbol in cases:
        checker.frame(pairs, plain_desc(symbol, burst=10 + symbol), PLAIN.cfg_ref())
        await bench.spaced(pairs, plain_desc(symbol, burst=10 + symbol), SPACING)
    await bench.idle(SETTLE)
    checker.compare(bench, label="special")
    results = {label: fields for (label, _, _), (_, fields) in zip(cases, bench.outputs)}
    for label, fields in results.items():
        print(f"{label}: {fields}", flush=True)
    assert results["full scale"]["snr"] == 255
    assert results["anti"]["snr"] == 0
    for label in ("zero", "anti", "cancelling pairs", "cancelling pairs, negative polarity"):
        fields = results[label]
        assert (fields["cpe_cos"], fields["cpe_sin"]) == (16384, 0), f"{label}: phasor is not (16384, 0)"
    assert results["cancelling pairs"]["snr"] > 0, "the cancelling case must keep a nonzero SNR code"


@cocotb.test()
async def receiver_levels(dut):
    """Q3.12 pilots: phasor and SNR code equal the reference and the model."""
    bench = Bench(dut)
    await bench.start()
    dut.cfg_slots_i.value = pack_slots([PLAIN])
    checker = Checker()
    rng = np.random.default_rng(17)
    sent = []
    for symbol in range(300):
        count = int(rng.integers(1, 17))
        pairs = make_pairs(rng, count, symbol, rng.uniform(-math.pi, math.pi), rng.uniform(10.0, 45.0),
                           amplitude=4096.0)
        # Give every frame its own burst, so its ramp is 0 as in the model's per-frame correction
        desc = plain_desc(symbol, burst=symbol % 256)
        checker.frame(pairs, desc, PLAIN.cfg_ref())
        await bench.spaced(pairs, desc, SPACING)
        sent.append((symbol, pairs))
    await bench.idle(SETTLE)
    checker.compare(bench, label="levels")
    codes = []
    for (symbol, pairs), (_, fields) in zip(sent, bench.outputs):
        lower_re, lower_im, upper_re, upper_im = ([p[side][part] for p in pairs] for side in (0, 1) for part in (0, 1))
        model = track_model.correction(lower_re, lower_im, upper_re, upper_im, symbol)
        assert fields["snr"] == model.snr, f"symbol {symbol}: SNR code {fields['snr']}, model {model.snr}"
        assert (fields["cpe_cos"], fields["cpe_sin"]) == (model.cpe_cos, model.cpe_sin), f"symbol {symbol}: phasor"
        codes.append(fields["snr"])
        pilot_power = sum((lr - ur) ** 2 + (li - ui) ** 2 for (lr, li), (ur, ui) in pairs)
        noise_power = sum((lr + ur) ** 2 + (li + ui) ** 2 for (lr, li), (ur, ui) in pairs)
        if 0 < fields["snr"] < 255:
            exact = 10 * math.log10((pilot_power - noise_power) / (2 * noise_power))
            assert abs(fields["snr"] / 4 - exact) <= 0.26, f"symbol {symbol}: code {fields['snr']} for {exact:.3f} dB"
    print(f"{len(sent)} frames equal the reference and the model, codes {min(codes)} to {max(codes)}", flush=True)


@cocotb.test()
async def period_two(dut):
    """M = 2 over 60 symbols: one update per period, each at symbol d + 3, loop converges."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    burst = Burst(np.random.default_rng(21), size=128, prefix=8, period=2, offset=0.02, snr_db=None,
                  bins=spread_bins(128, 4), burst_id=7)
    residuals = []
    bench.dut.cfg_slots_i.value = pack_slots([burst])
    for _ in range(60):
        residuals.append(burst.residual())
        pairs, desc = burst.next_frame()
        fields, update, shift, _ = checker.frame(pairs, desc, burst.cfg_ref())
        # Every update of an earlier period must have left before this frame's pilots
        for clock, seen in bench.updates:
            assert seen["symbol"] <= desc["symbol"] + 3
        landing = [u for _, u in bench.updates if u["symbol"] == desc["symbol"]]
        expect_landing = [e[1] for e in checker.expected[:-1] if e[1] and e[1]["symbol"] == desc["symbol"]]
        assert landing == expect_landing, f"symbol {desc['symbol']}: update not out before its frame"
        burst.order(update, shift)
        await bench.spaced(pairs, desc, SPACING)
    await bench.idle(SETTLE)
    updates, shifts = checker.compare(bench, label="period two")
    symbols = [u["symbol"] for _, u in bench.updates]
    assert symbols == [d + 3 for d in range(1, 60, 2)], f"update symbols {symbols}"
    assert updates == 30 and shifts == 0
    print(f"30 updates at d + 3, residual {residuals[0]:+.4f} -> {residuals[-1]:+.5f} subcarrier", flush=True)
    for index in range(0, 60, 10):
        print(f"  symbol {index}: residual {residuals[index]:+.5f}", flush=True)
    assert abs(residuals[-1]) < 2e-4, "loop did not converge"
    # The gain of 1/2 halves the residual every period once the update has landed
    assert abs(residuals[9]) < 0.02 / 6


@cocotb.test()
async def pair_limit(dut):
    """Large offsets need the pair estimate's branch; balanced noisy pairs hit its limit."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    rng = np.random.default_rng(5)
    for offset in (0.7, -0.9, 0.45):
        burst = Burst(rng, size=256, prefix=64, period=3, offset=offset, snr_db=35.0,
                      bins=spread_bins(256, 6), burst_id=20 + len(checker.expected) % 200)
        start = len(checker.expected)
        await run_bursts(bench, checker, [burst], 30)
        branches = [e[3].get("branch") for e in checker.expected[start:] if e[1] is not None]
        print(f"offset {offset:+.2f}: residual after 30 symbols {burst.residual():+.5f}, "
              f"branches {branches}", flush=True)
        assert abs(burst.residual()) < 0.01
        # One turn per symbol is 0.8 subcarrier here, so the first period needs the pair estimate
        if abs(offset) > 0.4:
            assert branches[0] == (1 if offset > 0 else -1), f"first branch {branches[0]}"
    # Pairs with nearly equal values give |F| far above one before the limit
    limited = 0
    for symbol in range(12):
        pairs = []
        for _ in range(len(burst.bins)):
            base = complex(rng.normal(0, 3000), rng.normal(0, 3000))
            nudge = complex(rng.normal(0, 40), rng.normal(0, 40))
            pairs.append(((clip(base.real), clip(base.imag)), (clip((base + nudge).real), clip((base + nudge).imag))))
        limited += sum(abs(track_ref.pair_estimate(p)) == track_ref.PAIR_ONE for p in pairs)
        desc = {"replay": 0, "burst_id": 99, "slot": 0, "symbol": symbol, "freq": 12345,
                "first_time": 500 + 320 * symbol}
        checker.frame(pairs, desc, burst.cfg_ref())
        await bench.spaced(pairs, desc, SPACING)
    await bench.idle(SETTLE)
    updates, _ = checker.compare(bench, label="pair limit")
    print(f"{limited} of {12 * len(burst.bins)} balanced pairs limited, {updates} updates equal the reference", flush=True)
    assert limited > 6 * len(burst.bins)


@cocotb.test()
async def slope_and_smoothing(dut):
    """Measured and filtered slope: ramp tracking at 20 ppm and smoothing with no drift."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    rng = np.random.default_rng(8)
    burst = Burst(rng, size=256, prefix=16, period=4, offset=0.0, snr_db=25.0,
                  bins=spread_bins(256, 4), burst_id=30)
    await run_bursts(bench, checker, [burst], 80)
    checker.compare(bench, label="no drift")
    measured = np.array([e[3]["measured"] for e in checker.expected[20:]])
    filtered = np.array([f["slope"] for _, f in bench.outputs[20:]])
    print(f"no drift, 25 dB: measured slope rms {np.sqrt(np.mean(measured ** 2)):.1f}, "
          f"filtered rms {np.sqrt(np.mean(filtered ** 2)):.1f} (2^-18 turn per subcarrier)", flush=True)
    assert np.sqrt(np.mean(filtered ** 2)) < 0.5 * np.sqrt(np.mean(measured ** 2))

    # Hold the window 0.005 sample off for the whole burst, as the channel estimate's noise can bias the pilots
    start = len(checker.expected)
    burst = Burst(rng, size=256, prefix=16, period=4, offset=0.0, snr_db=25.0,
                  bins=spread_bins(256, 4), burst_id=32)
    burst.drift = lambda symbol=None: Burst.drift(burst, symbol) + 0.005
    await run_bursts(bench, checker, [burst], 60)
    checker.compare(bench, start=start, label="constant slope")
    measured = np.array([e[3]["measured"] for e in checker.expected[start:]])
    applied = np.count_nonzero([f["slope"] for _, f in bench.outputs[start:]])
    print(f"constant slope, 25 dB: measured mean {np.mean(measured):.1f}, slope applied in {applied} of "
          f"{len(measured)} frames", flush=True)
    assert applied <= 3
    start = len(checker.expected)
    burst = Burst(rng, size=1024, prefix=64, period=4, offset=0.01, ppm=20.0, snr_db=30.0,
                  bins=spread_bins(1024, 8), burst_id=31)
    truth = []
    frames = 60
    bench.dut.cfg_slots_i.value = pack_slots([burst])
    for _ in range(frames):
        pairs, desc = burst.next_frame()
        truth.append(-burst.drift(desc["symbol"]) / burst.size * (1 << 18))
        _, update, shift, _ = checker.frame(pairs, desc, burst.cfg_ref())
        burst.order(update, shift)
        await bench.spaced(pairs, desc, SPACING)
    await bench.idle(SETTLE)
    checker.compare(bench, start=start, label="drift")
    slopes = np.array([f["slope"] for _, f in bench.outputs[start:]])
    error = slopes - np.array(truth)
    print(f"20 ppm: slope error after 20 symbols rms {np.sqrt(np.mean(error[20:] ** 2)):.2f}, "
          f"max {np.abs(error[20:]).max():.2f}", flush=True)
    assert np.abs(error[20:]).max() < 4.0

    # Check that the first two frames, before the gate can open, apply their own fit
    print(f"20 ppm: first two slopes {slopes[:2].tolist()} against {np.round(truth[:2], 1).tolist()}", flush=True)
    assert np.all(np.abs(error[:2]) < 0.5 * np.abs(np.array(truth[:2])))


async def shift_run(bench, checker, burst, frames):
    """Run a drifting burst; return the slope error against the window's true slope."""
    bench.dut.cfg_slots_i.value = pack_slots([burst])
    start = len(checker.expected)
    truth = []
    drift = []
    for _ in range(frames):
        pairs, desc = burst.next_frame()
        truth.append(-burst.drift(desc["symbol"]) / burst.size * (1 << 18))
        drift.append(burst.drift(desc["symbol"]))
        _, update, shift, _ = checker.frame(pairs, desc, burst.cfg_ref())
        burst.order(update, shift)
        await bench.spaced(pairs, desc, SPACING + 40)
    await bench.idle(SETTLE)
    _, shifts = checker.compare(bench, start=start, label=f"shift {burst.burst_id}")
    slopes = np.array([f["slope"] for _, f in bench.outputs[start:]])
    return shifts, slopes - np.array(truth), np.array(drift)


@cocotb.test()
async def shift_orders(dut):
    """Window shifts keep the drift within a sample at 20 ppm both ways, no slope step."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    rng = np.random.default_rng(13)
    burst = Burst(rng, size=2048, prefix=128, period=4, offset=0.02, ppm=20.0, snr_db=30.0,
                  bins=spread_bins(2048, 8), burst_id=40)
    shifts, error, drift = await shift_run(bench, checker, burst, 1023)
    print(f"N 2048, +20 ppm, 1023 symbols: {shifts} shifts, drift against the window "
          f"{drift.min():+.2f} to {drift.max():+.2f}, slope error max {np.abs(error[30:]).max():.2f}", flush=True)
    assert 40 <= shifts <= 50
    assert drift.min() > -0.5 and drift.max() < 1.0
    assert np.abs(error[30:]).max() < 3.0
    assert all(s["later"] == 1 for _, s in bench.shifts)
    count = len(bench.shifts)
    burst = Burst(rng, size=128, prefix=32, period=3, offset=-0.02, ppm=-20.0, snr_db=30.0,
                  bins=spread_bins(128, 4), burst_id=41)
    burst.drift_rate *= 15
    shifts, error, drift = await shift_run(bench, checker, burst, 300)
    print(f"N 128, -300 ppm, 300 symbols: {shifts} shifts, drift {drift.min():+.2f} to {drift.max():+.2f}, "
          f"slope error max {np.abs(error[30:]).max():.1f}", flush=True)
    assert shifts >= 12
    assert drift.min() > -1.0 and drift.max() < 0.5
    assert all(s["later"] == 0 for _, s in bench.shifts[count:])


async def ramp_run(bench, checker, burst, frames):
    """Run a drifting burst; return the phase left at DC and the band edges per frame."""
    bench.dut.cfg_slots_i.value = pack_slots([burst])
    start = len(checker.expected)
    truths = []
    for _ in range(frames):
        pairs, desc = burst.next_frame()
        truths.append(dict(burst.truth))
        _, update, shift, _ = checker.frame(pairs, desc, burst.cfg_ref())
        burst.order(update, shift)
        await bench.spaced(pairs, desc, SPACING)
    await bench.idle(SETTLE)
    half = max(abs(k) for k in burst.bins)
    errors = []
    for truth, (_, fields) in zip(truths, bench.outputs[start:]):
        burst.truth = truth
        errors.append(max(abs(e) for e in burst.data_error(fields, (-half, 0, half))))
    return start, np.array(errors)


@cocotb.test()
async def ramp_maps(dut):
    """Growing ramp at 20 ppm: a map centred off DC and edge pairs beyond a quarter turn."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    rng = np.random.default_rng(23)
    cases = [
        ("off DC, N 2048", 2048, 256, [-850, -653, -438, 331], 60, 20.0),
        ("off DC, N 512", 512, 64, [-211, -162, -109, 82], 60, -20.0),
        ("edges, N 512", 512, 64, [-223, -212, 211, 222], 120, 20.0),
        ("edges, N 2048", 2048, 256, [-895, -850, 849, 894], 60, -20.0),
    ]
    for index, (label, size, prefix, bins, frames, ppm) in enumerate(cases):
        burst = Burst(rng, size=size, prefix=prefix, period=4, offset=0.01, ppm=ppm, snr_db=35.0,
                      bins=bins, burst_id=70 + index)
        start, errors = await ramp_run(bench, checker, burst, frames)
        ramps = [abs(e[3]["ramp"]) * max(abs(k) for k in bins) / (1 << 16) for e in checker.expected[start:]]
        print(f"{label}, {ppm:+.0f} ppm, {frames} symbols: phase left on the data {errors[:4].max():.3f} rad "
              f"in the first 4 symbols, {errors[4:].max():.3f} rad after, predicted ramp at the outer pair "
              f"up to {max(ramps):.2f} quarter turn, residual offset {burst.residual():+.5f}", flush=True)
        assert errors[4:].max() < 0.1, f"{label}: {errors[4:].max():.3f} rad left on the data"
        assert abs(burst.residual()) < 0.002, f"{label}: residual offset {burst.residual():+.5f}"
        checker.compare(bench, start=start, label=label)
        if label.startswith("edges"):
            assert max(ramps) > 1.0, f"{label}: the outer pair never passed a quarter turn"


@cocotb.test()
async def both_contexts(dut):
    """Live and replay frames interleaved: own state each, the replay orders nothing."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    rng = np.random.default_rng(44)
    live = Burst(rng, size=256, prefix=32, period=3, offset=0.03, ppm=100.0, snr_db=30.0,
                 bins=spread_bins(256, 6), burst_id=50, slot=1)
    replay = Burst(rng, size=512, prefix=64, period=5, offset=0.001, ppm=-20.0, snr_db=30.0,
                   bins=spread_bins(512, 8), burst_id=49, replay=1, slot=2)
    order = [int(rng.integers(0, 2)) for _ in range(120)]
    await run_bursts(bench, checker, [live, replay], 0, rng=rng, order=order)
    updates, shifts = checker.compare(bench, label="contexts")
    assert all(u["replay"] == 0 for _, u in bench.updates)
    replay_outputs = [f for _, f in bench.outputs if f["replay"]]
    print(f"{len(bench.outputs)} frames, {len(replay_outputs)} replay, {updates} updates, {shifts} shifts",
          flush=True)
    assert updates == sum(1 for w in order if w == 0) // 3


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset inside a frame and with results in flight, then a frame on the first clock after."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(9)
    burst = Burst(rng, size=256, prefix=32, period=2, offset=0.05, ppm=50.0, snr_db=30.0,
                  bins=spread_bins(256, 6), burst_id=60)
    checker = Checker()
    await run_bursts(bench, checker, [burst], 9)
    checker.compare(bench, label="before reset")
    print("reset after three of six pilot beats", flush=True)
    pairs, desc = burst.next_frame()
    await bench.frame(pairs, desc, stop_after=3)
    await bench.reset()
    await bench.idle(SETTLE)
    assert len(bench.outputs) == 9, "a result left for a frame cut by the reset"
    print("reset while a result and an update are in the pipeline", flush=True)
    pairs, desc = burst.next_frame()
    await bench.spaced(pairs, desc, SPACING)
    await bench.idle(40)
    await bench.reset()
    await bench.idle(SETTLE)
    assert len(bench.outputs) == 9, "a result left after the reset"
    print("frame of a loaded burst from the first clock after reset", flush=True)
    checker.tracker.reset()
    checker.expected = [None] * 9
    await bench.reset()
    pairs, desc = burst.next_frame()
    checker.frame(pairs, desc, burst.cfg_ref())
    await bench.frame(pairs, desc)
    await run_bursts(bench, checker, [burst], 8)
    updates, _ = checker.compare(bench, start=9, label="after reset")
    print(f"after reset the context reloads at symbol {desc['symbol']}, {updates} updates", flush=True)
    assert updates == 4


@cocotb.test()
async def random_traffic(dut):
    """Random geometry, maps, offsets, drift and spacing on fixed seeds, both contexts."""
    bench = Bench(dut)
    await bench.start()
    checker = Checker()
    total = 0
    for seed in (101, 102, 103, 104):
        rng = np.random.default_rng(seed)
        bursts = []
        for slot, replay in ((0, 0), (3, 1)):
            size = 1 << int(rng.integers(7, 12))
            prefix = int(rng.integers(size // 16, size // 4 + 1))
            pairs = int(rng.integers(2, 17))
            bins = spread_bins(size, pairs, half=int(size * rng.uniform(0.2, 0.45)), rng=rng)
            bursts.append(Burst(rng, size=size, prefix=prefix, period=int(rng.integers(2, 9)),
                                bins=bins, offset=float(rng.uniform(-0.3, 0.3)),
                                ppm=float(rng.uniform(-60, 60)), snr_db=float(rng.uniform(8, 40)),
                                burst_id=int(rng.integers(0, 256)), replay=replay, slot=slot,
                                start=int(rng.integers(0, 1 << 24)), freq=int(rng.integers(0, 1 << 32)),
                                phase_noise=float(rng.uniform(0, 0.02))))
        if bursts[0].burst_id == bursts[1].burst_id:
            bursts[1].burst_id ^= 1
        order = [int(rng.random() < 0.3) for _ in range(90)]
        start = len(checker.expected)
        await run_bursts(bench, checker, bursts, 0, rng=rng, order=order)
        updates, shifts = checker.compare(bench, start=start, label=f"seed {seed}")
        total += len(order)
        print(f"seed {seed}: N {bursts[0].size}/{bursts[1].size}, M {bursts[0].period}, "
              f"P {len(bursts[0].bins)}, {len(order)} frames, {updates} updates, {shifts} shifts", flush=True)
    print(f"{total} random frames equal the reference", flush=True)
