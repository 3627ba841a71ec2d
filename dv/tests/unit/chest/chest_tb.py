"""Directed tests of hm_chest against the reference of its specification."""

import math
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import chest_ref
import chest_stimulus
from hm_structs import BIN, CUT, DESC, KIND_CES1, KIND_CES2, KIND_DATA, pack_exponents, pack_slots

ANTENNAS = int(os.environ.get("HM_CHEST_ANTENNAS", "4"))
CLOCK_NS = 10
READY_TIMEOUT = 6000


def bitrev(value, bits):
    return int(f"{value:0{bits}b}"[::-1], 2)


def slot_config(fft_log2, half, span, cp=None):
    fft_size = 1 << fft_log2
    return {
        "fft_log2": fft_log2,
        "cp_len": cp if cp is not None else fft_size // 8,
        "occ_half": half,
        "smooth_span": span,
        "ant_mask": (1 << ANTENNAS) - 1,
        "sample_period": 4,
        "track_period": 4,
    }


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.slots = [slot_config(8, 100, 1) for _ in range(4)]
        self.errors = 0
        self.check_fails = []
        self.fail_clocks = []
        self.ready_clocks = []
        self.clock = 0

    async def start(self):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.bin_valid_i.value = 0
        dut.desc_valid_i.value = 0
        dut.cut_valid_i.value = 0
        dut.bank_release_i.value = 0
        dut.ch_rd_valid_i.value = 0
        dut.ch_rd_bank_i.value = 0
        dut.ch_rd_bin_i.value = 0
        dut.bin_i.value = 0
        dut.desc_i.value = 0
        dut.cut_i.value = 0
        self.set_slots()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        cocotb.start_soon(self.monitor())
        await self.reset()

    def set_slots(self):
        self.dut.cfg_slots_i.value = pack_slots(self.slots)

    async def reset(self, cycles=3):
        self.dut.rst_ni.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    async def monitor(self):
        ready_before = False
        while True:
            await FallingEdge(self.dut.clk_i)
            self.clock += 1
            if self.dut.rst_ni.value == 1 and int(self.dut.error_o.value):
                self.errors += 1
            if self.dut.rst_ni.value == 1 and int(self.dut.check_fail_o.value):
                ready = int(self.dut.bank_ready_o.value)
                self.check_fails.append((int(self.dut.check_burst_o.value), ready))
                self.fail_clocks.append(self.clock)
            if self.dut.rst_ni.value == 1 and int(self.dut.bank_ready_o.value) & 1 and not ready_before:
                self.ready_clocks.append(self.clock)
            ready_before = self.dut.rst_ni.value == 1 and int(self.dut.bank_ready_o.value) & 1

    async def frame(self, kind, burst, values, exps, use, slot=0, replay=0, stop_after=None,
                    cut_at=None, lanes=None):
        """Send one frame in bit-reversed order, the antennas of a bin in a row.

        `lanes` is the frame's antenna set, by default the used set.
        """
        dut = self.dut
        fft_log2 = self.slots[slot]["fft_log2"]
        fft_size = 1 << fft_log2
        lanes = use if lanes is None else lanes
        active = [a for a in range(ANTENNAS) if (lanes >> a) & 1]
        desc = DESC.pack(replay=replay, burst_id=burst, slot=slot, kind=kind, ant_frame=lanes,
                         ant_use=use, exponent=pack_exponents(exps))
        beats = [(bitrev(i, fft_log2), a) for i in range(fft_size) for a in active]
        for index, (b, a) in enumerate(beats):
            if stop_after is not None and index == stop_after:
                break
            re, im = values.get((a, b), (0, 0))
            first = index == 0
            dut.bin_valid_i.value = 1
            dut.bin_i.value = BIN.pack(first=first, last=index == len(beats) - 1, bin=b,
                                       antenna=a, re=re, im=im)
            dut.desc_valid_i.value = int(first)
            dut.desc_i.value = desc if first else 0
            if cut_at is not None and index == cut_at[0]:
                dut.cut_valid_i.value = 1
                dut.cut_i.value = CUT.pack(replay=replay, burst_id=burst, none_valid=cut_at[1])
            else:
                dut.cut_valid_i.value = 0
            await FallingEdge(dut.clk_i)
        dut.bin_valid_i.value = 0
        dut.desc_valid_i.value = 0
        dut.cut_valid_i.value = 0

    async def cut(self, burst, replay=0, none_valid=1):
        self.dut.cut_valid_i.value = 1
        self.dut.cut_i.value = CUT.pack(replay=replay, burst_id=burst, none_valid=none_valid)
        await FallingEdge(self.dut.clk_i)
        self.dut.cut_valid_i.value = 0

    async def release(self, bank):
        self.dut.bank_release_i.value = 1 << bank
        await FallingEdge(self.dut.clk_i)
        self.dut.bank_release_i.value = 0

    async def wait_ready(self, bank):
        """Wait for the bank and return the clocks since the previous frame's last beat."""
        for clocks in range(1, READY_TIMEOUT):
            if (int(self.dut.bank_ready_o.value) >> bank) & 1:
                return clocks
            await FallingEdge(self.dut.clk_i)
        raise AssertionError(f"bank {bank} never became ready")

    def noise_codes(self, bank):
        word = int(self.dut.noise_var_o.value)
        return [(word >> (16 * (bank * ANTENNAS + a))) & 0xFFFF for a in range(ANTENNAS)]

    def exponents(self, bank):
        word = int(self.dut.bank_exp_o.value)
        return [(word >> (4 * (bank * ANTENNAS + a))) & 0xF for a in range(ANTENNAS)]


async def read_all(bench, bank, fft_size):
    """Issue reads of bins 0 .. N-1 and collect the data two clocks after each."""
    dut = bench.dut
    result = {}
    for step in range(fft_size + 2):
        if step < fft_size:
            dut.ch_rd_valid_i.value = 1
            dut.ch_rd_bank_i.value = bank
            dut.ch_rd_bin_i.value = step
        else:
            dut.ch_rd_valid_i.value = 0
        await FallingEdge(dut.clk_i)
        if step >= 1:
            b = step - 1
            word = int(dut.ch_rd_data_o.value)
            for a in range(ANTENNAS):
                chunk = (word >> (32 * a)) & 0xFFFFFFFF
                re = chunk >> 16
                im = chunk & 0xFFFF
                re -= (re >> 15) << 16
                im -= (im >> 15) << 16
                result[(a, b)] = (re, im)
    return result


def make_ces(rng, fft_size, half, snr_db, rotation, gains, amplitude=40000.0, exps=(0, 0),
             taps=4):
    """CES1 and CES2 bin values of a random multipath channel per antenna.

    Returns the two value maps and the noise variance per complex bin of
    CES1's scale.
    """
    ces1 = {}
    ces2 = {}
    sigma2 = amplitude**2 / 10 ** (snr_db / 10)
    for a in range(ANTENNAS):
        tap = (rng.standard_normal(taps) + 1j * rng.standard_normal(taps)) / math.sqrt(2 * taps)
        for b in range(fft_size):
            k = b - fft_size if b >= fft_size // 2 else b
            channel = gains[a] * amplitude * np.sum(
                tap * np.exp(-2j * np.pi * np.arange(taps) * k / fft_size))
            x = chest_ref.ces_value(k, half) if chest_ref.occupied(k, half) else 0
            noise1 = math.sqrt(sigma2 / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
            noise2 = math.sqrt(sigma2 / 2) * (rng.standard_normal() + 1j * rng.standard_normal())
            y1 = x * channel + noise1
            y2 = (x * channel * np.exp(1j * rotation) + noise2) / 2 ** (exps[1] - exps[0])
            ces1[(a, b)] = clip_bin(y1)
            ces2[(a, b)] = clip_bin(y2)
    return ces1, ces2, sigma2


def clip_bin(value):
    top = (1 << 17) - 1
    return (int(max(-top, min(top, round(value.real)))),
            int(max(-top, min(top, round(value.imag)))))


def check_bank(bench, bank, expect, got, label):
    mismatches = [key for key, value in expect["estimate"].items() if got[key] != value]
    assert not mismatches, (
        f"{label}: {len(mismatches)} estimate mismatches, first {mismatches[0]}: "
        f"expected {expect['estimate'][mismatches[0]]}, read {got[mismatches[0]]}")
    codes = bench.noise_codes(bank)
    assert codes == expect["noise"], f"{label}: noise codes {codes}, expected {expect['noise']}"
    assert bench.exponents(bank) == expect["common"], f"{label}: exponents differ"


async def run_burst(bench, rng, burst, span, snr_db, rotation, gains, exps=(3, 3), slot=0,
                    use=None):
    use = (1 << ANTENNAS) - 1 if use is None else use
    cfg = bench.slots[slot]
    fft_size = 1 << cfg["fft_log2"]
    ces1, ces2, sigma2 = make_ces(rng, fft_size, cfg["occ_half"], snr_db, rotation, gains,
                                  exps=exps)
    expect = chest_ref.estimate(ces1, ces2, [exps[0]] * ANTENNAS, [exps[1]] * ANTENNAS, use,
                                use, fft_size, cfg["occ_half"], span)
    await bench.frame(KIND_CES1, burst, ces1, [exps[0]] * ANTENNAS, use, slot=slot)
    await bench.frame(KIND_CES2, burst, ces2, [exps[1]] * ANTENNAS, use, slot=slot)
    return expect, sigma2


@cocotb.test()
async def smoothing_spans(dut):
    """Bit-exact estimate and noise codes for every span, with unequal exponents."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(11)
    gains = [1.0, 0.5, 0.8, 0.3][:ANTENNAS]
    for burst, span in enumerate((1, 3, 5, 7)):
        bench.slots[0] = slot_config(8, 100, span)
        bench.set_slots()
        exps = (3, 4) if span == 5 else (2, 2)
        print(f"span {span}: CES1 and CES2 of burst {burst}, exponents {exps}", flush=True)
        expect, _ = await run_burst(bench, rng, burst, span, 25.0, 0.3, gains, exps=exps)
        clocks = await bench.wait_ready(0)
        print(f"span {span}: ready {clocks} clocks after the last bin", flush=True)
        expected = 256 + 103 + ANTENNAS
        assert clocks == expected, f"span {span}: ready after {clocks} clocks, expected N + 103 + A"
        got = await read_all(bench, 0, 256)
        check_bank(bench, 0, expect, got, f"span {span}")
        assert int(dut.bank_burst_o.value) & 0xFF == burst
        await bench.release(0)
        print(f"span {span}: estimate and noise codes match", flush=True)


@cocotb.test()
async def noise_accuracy(dut):
    """Noise variance within 1 dB of the truth at 30 and 10 dB with a 2% offset rotation."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(23)
    fft_log2 = 9
    fft_size = 1 << fft_log2
    cp = fft_size // 4
    half = 200
    rotation = 2 * math.pi * 0.02 * (fft_size + cp) / fft_size
    gains = [1.0, 0.7, 0.45, 0.9][:ANTENNAS]
    bench.slots[1] = slot_config(fft_log2, half, 3, cp=cp)
    bench.set_slots()
    for burst, snr_db in ((40, 30.0), (41, 10.0)):
        exps = (5, 5)
        print(f"{snr_db} dB, rotation {rotation:.3f} rad: burst {burst}", flush=True)
        expect, sigma2 = await run_burst(bench, rng, burst, 3, snr_db, rotation, gains, exps=exps,
                                         slot=1)
        await bench.wait_ready(0)
        got = await read_all(bench, 0, fft_size)
        check_bank(bench, 0, expect, got, f"{snr_db} dB")
        truth = sigma2 / 16.0
        for a, code in enumerate(bench.noise_codes(0)):
            measured = chest_ref.noise_value(code)
            error_db = 10 * math.log10(measured / truth)
            print(f"  antenna {a}: noise {measured} against {truth:.0f}, {error_db:+.2f} dB",
                  flush=True)
            assert abs(error_db) < 1.0, f"antenna {a} noise off by {error_db:.2f} dB"
        await bench.release(0)


@cocotb.test()
async def banks_and_cuts(dut):
    """Allocation, no free bank, release, cuts and interleaved CES frames."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 50, 3)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(5)
    gains = [1.0] * ANTENNAS
    use = (1 << ANTENNAS) - 1
    exps = [1] * ANTENNAS

    def burst_values():
        return make_ces(rng, 128, 50, 20.0, 0.1, gains, exps=(1, 1))

    # Interleave two bursts, the second pass waits for the first
    print("interleaved CES frames of bursts 1 and 2", flush=True)
    a1, a2, _ = burst_values()
    b1, b2, _ = burst_values()
    await bench.frame(KIND_CES1, 1, a1, exps, use)
    await bench.frame(KIND_CES1, 2, b1, exps, use, replay=1)
    assert int(dut.bank_free_o.value) == 0, "both banks taken, bank_free_o still high"
    await bench.frame(KIND_CES2, 1, a2, exps, use)
    await bench.frame(KIND_CES2, 2, b2, exps, use, replay=1)
    await bench.wait_ready(0)
    await bench.wait_ready(1)
    expect_a = chest_ref.estimate(a1, a2, exps, exps, use, use, 128, 50, 3)
    expect_b = chest_ref.estimate(b1, b2, exps, exps, use, use, 128, 50, 3)
    check_bank(bench, 0, expect_a, await read_all(bench, 0, 128), "burst 1")
    check_bank(bench, 1, expect_b, await read_all(bench, 1, 128), "burst 2")
    assert (int(dut.bank_replay_o.value) & 3) == 2
    assert bench.errors == 0

    # A data frame of burst 1 leaves the bank alone and raises nothing
    await bench.frame(KIND_DATA, 1, a1, exps, use)
    assert bench.errors == 0
    assert int(dut.bank_valid_o.value) == 3

    # A third CES1 finds no bank, and the bank of burst 1 stays because data reached it
    print("CES1 with no free bank raises the error", flush=True)
    await bench.frame(KIND_CES1, 3, a1, exps, use)
    await FallingEdge(dut.clk_i)
    assert bench.errors == 1, f"expected one error pulse, saw {bench.errors}"
    assert int(dut.bank_valid_o.value) == 3, "the CES1 with no bank freed a bank in use"

    # Release one bank, cut the other
    print("release bank 0, cut burst 2 with no valid symbol", flush=True)
    await bench.release(0)
    assert int(dut.bank_valid_o.value) == 2
    await bench.cut(2, replay=1, none_valid=0)
    assert int(dut.bank_valid_o.value) == 2, "a cut with valid symbols freed the bank"
    await bench.cut(2, replay=1, none_valid=1)
    assert int(dut.bank_valid_o.value) == 0, "cut did not free the bank"

    # A cut in the middle of CES2 drops the rest of the frame silently
    print("cut in the middle of CES2, later CES2 of the cut burst dropped", flush=True)
    await bench.frame(KIND_CES1, 4, a1, exps, use)
    await bench.frame(KIND_CES2, 4, a2, exps, use, cut_at=(200, 1))
    assert int(dut.bank_valid_o.value) == 0
    await bench.frame(KIND_CES2, 4, a2, exps, use)
    assert bench.errors == 1, "a frame of the cut burst raised the error"

    # A CES2 with no bank is an error
    await bench.frame(KIND_CES2, 9, a2, exps, use)
    await FallingEdge(dut.clk_i)
    assert bench.errors == 2

    # The banks still work
    print("burst 5 after the cuts", flush=True)
    await bench.frame(KIND_CES1, 5, b1, exps, use)
    await bench.frame(KIND_CES2, 5, b2, exps, use)
    await bench.wait_ready(0)
    check_bank(bench, 0, expect_b, await read_all(bench, 0, 128), "burst 5")

    # Release while the other bank's pass runs
    print("release during a pass of the other bank", flush=True)
    await bench.frame(KIND_DATA, 5, b1, exps, use)
    await bench.frame(KIND_CES1, 6, a1, exps, use)
    await bench.frame(KIND_CES2, 6, a2, exps, use)
    for _ in range(90):
        await FallingEdge(dut.clk_i)
    await bench.release(0)
    await bench.wait_ready(1)
    check_bank(bench, 1, expect_a, await read_all(bench, 1, 128), "burst 6")


@cocotb.test()
async def reset_in_traffic(dut):
    """Reset in the middle of CES2 and in a pass, then a burst from the first clock."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 40, 5)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(77)
    use = (1 << ANTENNAS) - 1
    exps = [0] * ANTENNAS
    c1, c2, _ = make_ces(rng, 128, 40, 20.0, -0.2, [1.0] * ANTENNAS, exps=(0, 0))
    expect = chest_ref.estimate(c1, c2, exps, exps, use, use, 128, 40, 5)

    print("reset in the middle of CES2", flush=True)
    await bench.frame(KIND_CES1, 7, c1, exps, use)
    cocotb.start_soon(bench.frame(KIND_CES2, 7, c2, exps, use, stop_after=150))
    for _ in range(100):
        await FallingEdge(dut.clk_i)
    await bench.reset()
    for _ in range(60):
        await FallingEdge(dut.clk_i)
    assert int(dut.bank_valid_o.value) == 0
    assert int(dut.bank_free_o.value) == 1

    print("reset in the middle of a pass", flush=True)
    await bench.frame(KIND_CES1, 8, c1, exps, use)
    await bench.frame(KIND_CES2, 8, c2, exps, use)
    for _ in range(120):
        await FallingEdge(dut.clk_i)
    assert int(dut.bank_ready_o.value) == 0
    await bench.reset()
    assert int(dut.bank_valid_o.value) == 0

    print("burst from the first clock after reset", flush=True)
    await bench.frame(KIND_CES1, 9, c1, exps, use)
    await bench.frame(KIND_CES2, 9, c2, exps, use)
    await bench.wait_ready(0)
    check_bank(bench, 0, expect, await read_all(bench, 0, 128), "after reset")
    assert bench.errors == 0


async def checked_burst(bench, burst, ces1, ces2, exps, slot, label, replay=0):
    """Send one burst, compare the bank with the reference and return the check result."""
    cfg = bench.slots[slot]
    fft_size = 1 << cfg["fft_log2"]
    use = (1 << ANTENNAS) - 1
    expect = chest_ref.estimate(ces1, ces2, [exps[0]] * ANTENNAS, [exps[1]] * ANTENNAS, use, use,
                                fft_size, cfg["occ_half"], cfg["smooth_span"])
    fails = len(bench.check_fails)
    await bench.frame(KIND_CES1, burst, ces1, [exps[0]] * ANTENNAS, use, slot=slot, replay=replay)
    await bench.frame(KIND_CES2, burst, ces2, [exps[1]] * ANTENNAS, use, slot=slot, replay=replay)
    clocks = await bench.wait_ready(0)
    assert clocks == fft_size + 103 + ANTENNAS, f"{label}: ready after {clocks} clocks"
    check_bank(bench, 0, expect, await read_all(bench, 0, fft_size), label)
    got = bench.check_fails[fails:]
    if got:
        lead = bench.ready_clocks[-1] - bench.fail_clocks[-1]
        print(f"{label}: failure {lead} clocks before ready", flush=True)
        assert lead == ANTENNAS + 2, f"{label}: failure {lead} clocks before ready, expected A + 2"

    ratio, bound = chest_stimulus.coherence_ratio(expect)
    print(f"{label}: |C|/E {ratio:.3f}, (4 max + 2 min) / 4E {bound:.3f}, "
          f"reference {'fails' if expect['check_fail'] else 'passes'}, reported {got}", flush=True)
    want = [(burst, 0)] if expect["check_fail"] and not replay else []
    assert got == want, f"{label}: expected failures {want} (burst, ready), saw {got}"
    await bench.release(0)
    return expect["check_fail"]


@cocotb.test()
async def coherence_good_bursts(dut):
    """Correct bursts in the four-tap channel at CP = N/16, 2% residual and 10 dB never fail."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(41)
    fft_log2 = 7
    fft_size = 1 << fft_log2
    cp = fft_size // 16
    half = 7 * fft_size // 16 - 1
    bench.slots[1] = slot_config(fft_log2, half, 3, cp=cp)
    bench.set_slots()
    exps = (2, 2)
    for count in range(8):
        residual = 0.02 if count % 2 == 0 else -0.02
        ces1, ces2 = chest_stimulus.four_tap_ces(rng, fft_size, cp, half, ANTENNAS, 10.0, residual)
        failed = await checked_burst(bench, 70 + count, ces1, ces2, exps, 1,
                                     f"good burst {count}, residual {residual:+.2f}")
        assert not failed, f"the reference fails good burst {count}"


@cocotb.test()
async def coherence_folded_bursts(dut):
    """A fine estimate one subcarrier off fails at CP = N/16, N/8 and N/4, a replay is not checked."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(43)
    fft_log2 = 7
    fft_size = 1 << fft_log2
    half = 7 * fft_size // 16 - 1
    exps = (2, 2)
    burst = 80
    for cp in (fft_size // 16, fft_size // 8, fft_size // 4):
        bench.slots[2] = slot_config(fft_log2, half, 3, cp=cp)
        bench.set_slots()
        for fold in (1, -1):
            residual = -0.02 * fold
            ces1, ces2 = chest_stimulus.four_tap_ces(rng, fft_size, cp, half, ANTENNAS, 10.0,
                                                     residual, fold=fold)
            failed = await checked_burst(bench, burst, ces1, ces2, exps, 2,
                                         f"CP {cp}, fold {fold:+d}, residual {residual:+.2f}")
            assert failed, f"the reference passes a fold at CP {cp}"
            burst += 1

    # The same fold in a replay pass raises nothing
    await checked_burst(bench, burst, ces1, ces2, exps, 2, "replay of a folded burst", replay=1)


@cocotb.test()
async def coherence_threshold(dut):
    """Constructed estimates just above and just below E/4, with C real and at 45 degrees."""
    bench = Bench(dut)
    await bench.start()
    fft_log2 = 7
    fft_size = 1 << fft_log2
    half = 52
    bench.slots[3] = slot_config(fft_log2, half, 1, cp=fft_size // 8)
    bench.set_slots()
    burst = 100
    for turn in (0.0, math.pi / 4):
        # Find the flip count at which the reference starts to fail
        outcomes = {}
        flips = 0
        while True:
            ces, pairs = chest_stimulus.sign_pattern_ces(fft_size, half, ANTENNAS, flips, turn)
            use = (1 << ANTENNAS) - 1
            expect = chest_ref.estimate(ces, ces, [0] * ANTENNAS, [0] * ANTENNAS, use, use,
                                        fft_size, half, 1)
            outcomes[flips] = (ces, expect["check_fail"])
            if expect["check_fail"]:
                break
            flips += 1
        assert flips > 0
        print(f"C at {round(-math.degrees(turn))} degrees: the reference fails from {flips} sign "
              f"changes in {pairs} pairs", flush=True)
        for count in (flips - 1, flips):
            ces, want = outcomes[count]
            failed = await checked_burst(bench, burst, ces, ces, (0, 0), 3,
                                         f"{count} sign changes, C at {round(-math.degrees(turn))} "
                                         "degrees")
            assert failed == want
            burst += 1


@cocotb.test()
async def cut_memory(dut):
    """Frames of a burst cut before three later cuts are dropped silently, a fifth cut forgets the first."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 50, 3)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(8)
    use = (1 << ANTENNAS) - 1
    exps = [1] * ANTENNAS
    c1, c2, _ = make_ces(rng, 128, 50, 20.0, 0.1, [1.0] * ANTENNAS, exps=(1, 1))

    # CES2 of a burst whose bank was freed by its cut, three cuts later
    await bench.frame(KIND_CES1, 20, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 1
    for burst in (20, 21, 22, 23):
        await bench.cut(burst)
    assert int(dut.bank_valid_o.value) == 0, "the cut did not free the bank"
    await bench.frame(KIND_CES2, 20, c2, exps, use)
    await FallingEdge(dut.clk_i)
    assert bench.errors == 0, "CES2 of a burst cut three cuts earlier raised the error"
    print("CES2 of a burst cut three cuts earlier dropped without an error", flush=True)

    # A late CES1 of a cut burst takes no bank
    for burst in (30, 31, 32, 33):
        await bench.cut(burst)
    await bench.frame(KIND_CES1, 30, c1, exps, use)
    await bench.frame(KIND_CES2, 30, c2, exps, use)
    await FallingEdge(dut.clk_i)
    assert int(dut.bank_valid_o.value) == 0, "a late CES1 of a cut burst took a bank"
    assert bench.errors == 0
    print("late CES1 and CES2 of a cut burst dropped, both banks stay free", flush=True)

    # A CES1 that is not cut clears the memory, so a reused id is taken again
    await bench.frame(KIND_CES1, 40, c1, exps, use)
    await bench.frame(KIND_CES2, 40, c2, exps, use)
    await bench.wait_ready(0)
    await bench.release(0)
    await bench.frame(KIND_CES1, 30, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 1, "the memory was not cleared by a CES1 that is not cut"
    await bench.cut(30)
    print("memory cleared by burst 40, burst id 30 taken again", flush=True)

    # A fifth cut forgets the first, but its CES2 follows the last CES1 and is dropped silently
    await bench.frame(KIND_CES1, 50, c1, exps, use)
    for burst in (50, 51, 52, 53, 54):
        await bench.cut(burst)
    await bench.frame(KIND_CES2, 50, c2, exps, use)
    await FallingEdge(dut.clk_i)
    assert bench.errors == 0, f"CES2 of a burst cut five cuts earlier raised {bench.errors} errors"
    assert int(dut.bank_valid_o.value) == 0
    print("CES2 of a burst cut five cuts earlier dropped without an error", flush=True)

    # A CES2 whose burst sent no CES1 is still an error
    await bench.frame(KIND_CES2, 55, c2, exps, use)
    await FallingEdge(dut.clk_i)
    assert bench.errors == 1, f"expected one error for a CES2 without its CES1, saw {bench.errors}"
    print("CES2 of a burst without a CES1 raised the error", flush=True)


@cocotb.test()
async def cuts_beyond_memory(dut):
    """Late CES frames of bursts cut more than four cuts earlier hold a bank only until the next CES1 of their context."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 50, 3)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(12)
    use = (1 << ANTENNAS) - 1
    exps = [1] * ANTENNAS
    c1, c2, _ = make_ces(rng, 128, 50, 20.0, 0.1, [1.0] * ANTENNAS, exps=(1, 1))
    expect = chest_ref.estimate(c1, c2, exps, exps, use, use, 128, 50, 3)

    # Six cuts in a row, then the late CES frames of the first cut burst
    for burst in range(20, 26):
        await bench.cut(burst)
    await bench.frame(KIND_CES1, 20, c1, exps, use)
    await bench.frame(KIND_CES2, 20, c2, exps, use)
    await bench.wait_ready(0)
    assert int(dut.bank_valid_o.value) == 1, "the late CES1 of burst 20 took no bank"
    assert bench.errors == 0
    print("late CES frames of burst 20, cut six cuts earlier, took bank 0", flush=True)

    # Repeat with burst 30, whose CES1 frees bank 0 and takes bank 1
    for burst in range(30, 36):
        await bench.cut(burst)
    await bench.frame(KIND_CES1, 30, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 2, "the CES1 of burst 30 did not free the bank of burst 20"
    await bench.frame(KIND_CES2, 30, c2, exps, use)
    assert bench.errors == 0
    print("CES1 of burst 30 freed the bank of burst 20", flush=True)

    # A replay CES1 leaves the stale live bank alone
    await bench.frame(KIND_CES1, 30, c1, exps, use, replay=1)
    assert int(dut.bank_valid_o.value) == 3, "a replay CES1 freed a live bank"
    assert (int(dut.bank_replay_o.value) & 3) == 1
    await bench.cut(30, replay=1)
    assert int(dut.bank_valid_o.value) == 2
    print("replay CES1 of burst 30 left the live bank of burst 30 alone", flush=True)

    # A normal burst finds a bank and estimates exactly
    await bench.frame(KIND_CES1, 40, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 1, "the CES1 of burst 40 did not free the bank of burst 30"
    await bench.frame(KIND_CES2, 40, c2, exps, use)
    await bench.wait_ready(0)
    check_bank(bench, 0, expect, await read_all(bench, 0, 128), "burst 40")
    assert bench.errors == 0
    print("burst 40 took bank 0 and its estimate matches", flush=True)

    # A bank that data has reached stays through the next CES1
    await bench.frame(KIND_DATA, 40, c1, exps, use)
    await bench.frame(KIND_CES1, 41, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 3, "the CES1 of burst 41 freed the bank of burst 40"
    await bench.frame(KIND_CES2, 41, c2, exps, use)
    await bench.wait_ready(1)
    check_bank(bench, 1, expect, await read_all(bench, 1, 128), "burst 41")
    await bench.release(0)
    await bench.release(1)
    print("bank of burst 40 kept after its data frame, burst 41 matches", flush=True)

    # The same in the replay context
    for burst in range(50, 56):
        await bench.cut(burst)
    await bench.frame(KIND_CES1, 50, c1, exps, use, replay=1)
    await bench.frame(KIND_CES2, 50, c2, exps, use, replay=1)
    await bench.wait_ready(0)
    await bench.frame(KIND_CES1, 60, c1, exps, use)
    assert int(dut.bank_valid_o.value) == 3, "a live CES1 freed a replay bank"
    await bench.frame(KIND_CES2, 60, c2, exps, use)
    await bench.wait_ready(1)
    check_bank(bench, 1, expect, await read_all(bench, 1, 128), "burst 60")
    await bench.release(1)
    await bench.frame(KIND_CES1, 61, c1, exps, use, replay=1)
    assert int(dut.bank_valid_o.value) == 2, "the replay CES1 of burst 61 did not free the bank of burst 50"
    await bench.frame(KIND_CES2, 61, c2, exps, use, replay=1)
    await bench.wait_ready(1)
    check_bank(bench, 1, expect, await read_all(bench, 1, 128), "replay of burst 61")
    await bench.release(1)
    assert bench.errors == 0
    print("replay CES1 of burst 61 freed the stale replay bank of burst 50 and matches", flush=True)


@cocotb.test()
async def live_cut_covers_replay(dut):
    """A live cut with none valid drops the replayed CES frames of its stored burst and frees their bank."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 50, 3)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(9)
    use = (1 << ANTENNAS) - 1
    exps = [1] * ANTENNAS
    c1, c2, _ = make_ces(rng, 128, 50, 20.0, 0.1, [1.0] * ANTENNAS, exps=(1, 1))

    # Replayed CES frames that arrive after the live cut take no bank
    await bench.cut(60, replay=0)
    await bench.frame(KIND_CES1, 60, c1, exps, use, replay=1)
    await bench.frame(KIND_CES2, 60, c2, exps, use, replay=1)
    await FallingEdge(dut.clk_i)
    assert int(dut.bank_valid_o.value) == 0, "a replayed CES1 after a live cut with none valid took a bank"
    assert bench.errors == 0
    print("replayed CES1 and CES2 after the live cut dropped, both banks free", flush=True)

    # A live cut frees the bank that a replayed CES1 took before it
    await bench.frame(KIND_CES1, 61, c1, exps, use, replay=1)
    assert int(dut.bank_valid_o.value) == 1
    await bench.cut(61, replay=0)
    assert int(dut.bank_valid_o.value) == 0, "the live cut did not free the replay bank of its burst"
    await bench.frame(KIND_CES2, 61, c2, exps, use, replay=1)
    await FallingEdge(dut.clk_i)
    assert int(dut.bank_valid_o.value) == 0
    assert bench.errors == 0, "the replayed CES2 of the cut burst raised the error"
    print("replay bank freed by the live cut, its CES2 dropped without an error", flush=True)

    # A replay cut still leaves the live context alone
    await bench.frame(KIND_CES1, 62, c1, exps, use)
    await bench.cut(62, replay=1)
    assert int(dut.bank_valid_o.value) == 1, "a replay cut freed a live bank"
    await bench.frame(KIND_CES2, 62, c2, exps, use)
    await bench.wait_ready(0)
    await bench.release(0)
    assert bench.errors == 0
    print("replay cut left the live bank of the same burst id alone", flush=True)


@cocotb.test()
async def replay_cuts_in_flight(dut):
    """The most cuts that fit in one frame's flight in the replay context still drop the replayed CES frames."""
    bench = Bench(dut)
    bench.slots[0] = slot_config(7, 50, 3)
    await bench.start()
    bench.set_slots()
    rng = np.random.default_rng(14)
    use = (1 << ANTENNAS) - 1
    exps = [1] * ANTENNAS
    c1, c2, _ = make_ces(rng, 128, 50, 20.0, 0.1, [1.0] * ANTENNAS, exps=(1, 1))
    expect = chest_ref.estimate(c1, c2, exps, exps, use, use, 128, 50, 3)

    # Live cut of the stored burst, two later live bursts cut, then the replay abort of the first
    await bench.frame(KIND_CES1, 70, c1, exps, use)
    await bench.frame(KIND_CES2, 70, c2, exps, use)
    await bench.wait_ready(0)
    await bench.release(0)
    for burst, replay in ((70, 0), (71, 0), (72, 0), (70, 1)):
        await bench.cut(burst, replay=replay)
    await bench.frame(KIND_CES1, 70, c1, exps, use, replay=1)
    await bench.frame(KIND_CES2, 70, c2, exps, use, replay=1)
    await FallingEdge(dut.clk_i)
    assert int(dut.bank_valid_o.value) == 0, "the replayed CES1 of burst 70 took a bank after four cuts"
    assert bench.errors == 0
    print("replayed CES frames of burst 70 dropped after four cuts in their flight", flush=True)

    # The next replay and live bursts find their banks and estimate exactly
    await bench.frame(KIND_CES1, 73, c1, exps, use, replay=1)
    await bench.frame(KIND_CES2, 73, c2, exps, use, replay=1)
    await bench.wait_ready(0)
    check_bank(bench, 0, expect, await read_all(bench, 0, 128), "replay of burst 73")
    await bench.frame(KIND_CES1, 74, c1, exps, use)
    await bench.frame(KIND_CES2, 74, c2, exps, use)
    await bench.wait_ready(1)
    check_bank(bench, 1, expect, await read_all(bench, 1, 128), "burst 74")
    await bench.release(0)
    await bench.release(1)
    assert bench.errors == 0
    print("replay of burst 73 and live burst 74 took banks and match", flush=True)


@cocotb.test()
async def drop_between_symbols(dut):
    """An antenna dropped after CES1 keeps its CES2 lane but leaves the rotation, estimate and noise."""
    bench = Bench(dut)
    await bench.start()
    rng = np.random.default_rng(61)
    bench.slots[0] = slot_config(7, 50, 3)
    bench.set_slots()
    gains = [1.0, 0.5, 0.8, 0.3][:ANTENNAS]
    full = (1 << ANTENNAS) - 1
    for dropped in range(ANTENNAS):
        use2 = full & ~(1 << dropped)
        exps = (2, 3)
        ces1, ces2, _ = make_ces(rng, 128, 50, 20.0, 0.4, gains, exps=exps)

        # Swing the dropped lane so that counting it would move the common rotation
        for b in range(128):
            if (dropped, b) in ces2:
                ces2[(dropped, b)] = (-ces2[(dropped, b)][0], -ces2[(dropped, b)][1])
        expect = chest_ref.estimate(ces1, ces2, [exps[0]] * ANTENNAS, [exps[1]] * ANTENNAS, full, use2,
                                    128, 50, 3)
        print(f"antenna {dropped} dropped between CES1 and CES2, CES2 with {ANTENNAS} lanes", flush=True)
        await bench.frame(KIND_CES1, 80 + dropped, ces1, [exps[0]] * ANTENNAS, full)
        await bench.frame(KIND_CES2, 80 + dropped, ces2, [exps[1]] * ANTENNAS, use2, lanes=full)
        await bench.wait_ready(0)
        got = await read_all(bench, 0, 128)
        kept = {key: value for key, value in expect["estimate"].items() if key[0] != dropped}
        mismatches = [key for key, value in kept.items() if got[key] != value]
        assert not mismatches, f"antenna {dropped} dropped: {len(mismatches)} estimate mismatches, first {mismatches[0]}"
        codes = bench.noise_codes(0)
        assert codes == expect["noise"], f"antenna {dropped} dropped: noise codes {codes}, expected {expect['noise']}"
        await bench.release(0)
        print(f"antenna {dropped} dropped: estimate of the others and noise codes match", flush=True)
    assert bench.errors == 0


def ramp_ces(fft_size, half, gains, turns, rotation, amplitude=60000.0):
    """Noise-free CES bins of a flat channel seen through a window 4 samples into the prefix."""
    ces1 = {}
    ces2 = {}
    for a in range(ANTENNAS):
        for b in range(fft_size):
            k = b - fft_size if b >= fft_size // 2 else b
            if not chest_ref.occupied(k, half):
                continue
            ramp = np.exp(-2j * np.pi * chest_ref.WINDOW_ADVANCE * k / fft_size)
            clean = gains[a] * amplitude * np.exp(1j * turns[a]) * ramp * chest_ref.ces_value(k, half)
            ces1[(a, b)] = clip_bin(clean)
            ces2[(a, b)] = clip_bin(clean * np.exp(1j * rotation))
    return ces1, ces2


@cocotb.test()
async def ramp_flat(dut):
    """A flat channel with the window-advance ramp keeps its unsmoothed value at spans 7 and 3."""
    bench = Bench(dut)
    await bench.start()
    fft_size, half, bound = 128, 52, 2
    gains = [1.0, 0.5, 0.8, 0.3][:ANTENNAS]
    turns = [0.4, -2.1, 1.3, 2.9][:ANTENNAS]
    use = (1 << ANTENNAS) - 1
    exps = [2] * ANTENNAS
    ces1, ces2 = ramp_ces(fft_size, half, gains, turns, 0.25)
    plain = chest_ref.estimate(ces1, ces2, exps, exps, use, use, fft_size, half, 1)["estimate"]
    for burst, span in enumerate((7, 3)):
        bench.slots[0] = slot_config(7, half, span)
        bench.set_slots()
        print(f"span {span}: flat channel with the advance ramp, N = {fft_size}, H = {half}", flush=True)
        expect = chest_ref.estimate(ces1, ces2, exps, exps, use, use, fft_size, half, span)
        await bench.frame(KIND_CES1, 90 + burst, ces1, exps, use)
        await bench.frame(KIND_CES2, 90 + burst, ces2, exps, use)
        await bench.wait_ready(0)
        got = await read_all(bench, 0, fft_size)

        # Compare with the unsmoothed estimate of the same bins, band edges and DC included
        worst = 0
        worst_key = None
        for key, value in plain.items():
            error = max(abs(got[key][0] - value[0]), abs(got[key][1] - value[1]))
            if error > worst:
                worst, worst_key = error, key
        print(f"span {span}: largest distance from the unsmoothed estimate {worst} LSB "
              f"(antenna, bin {worst_key})", flush=True)
        assert worst <= bound, f"span {span}: {worst} LSB from the unsmoothed estimate at {worst_key}"
        check_bank(bench, 0, expect, got, f"span {span}")
        await bench.release(0)
        print(f"span {span}: within {bound} LSB and bit-exact", flush=True)
    assert bench.errors == 0
