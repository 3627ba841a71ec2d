"""Self-tests of the NumPy model and the testbench's signal models."""

import logging
import os

import numpy as np
import pytest
from cocotbext.axi import AxiStreamFrame

import hm_common_model as common
from hm_env import RecordDecoder
from hm_model import acq, airif, channel, chest, demap, detect, eq, fft, fine, ingress, nco, receiver, stimulus, track
from hm_model import float as reference

FULL = os.environ.get("HM_FULL") == "1"


def test_prbs_first_outputs():
    """The generator from all ones starts 0, 0, 0, 0, 1, 1, 1, 0 and repeats every 127."""
    bits = airif.prbs(254)
    assert list(bits[:8]) == [0, 0, 0, 0, 1, 1, 1, 0]
    assert np.array_equal(bits[:127], bits[127:])


def test_training_block_symmetric():
    """B(N-1-n) = B(n) for every FFT size."""
    for log2 in range(7, 12):
        n_fft = 1 << log2
        cfg = airif.make_config(fft_log2=log2, occ_half=n_fft // 2 - n_fft // 16 - 1, pilot_bin=[-n_fft // 4, n_fft // 4])
        block = airif.training_block(cfg)
        assert np.allclose(block, block[::-1])
        assert abs(np.mean(np.abs(block) ** 2) - 1.0) < 1e-9


def test_constellations_gray_and_unit_energy():
    """Every map has unit mean energy and neighbouring levels differ in one bit."""
    for modulation, bits in airif.BITS_PER_SYMBOL.items():
        words = np.array([[(v >> (bits - 1 - j)) & 1 for j in range(bits)] for v in range(1 << bits)])
        points = airif.map_bits(words.reshape(-1), modulation)
        assert abs(np.mean(np.abs(points) ** 2) - 1.0) < 1e-12
        if bits >= 2:
            amplitude, rows = airif.axis_levels(bits // 2)
            assert np.all(np.diff(amplitude) < 0)
            assert np.all(np.sum(rows[1:] != rows[:-1], axis=1) == 1)
    assert airif.map_bits([0], airif.BPSK)[0] == 1


def test_pilot_map_rules():
    cfg = airif.make_config()
    assert airif.check_pilot_map(cfg) is None
    assert airif.check_pilot_map(dict(cfg, pilot_bin=[10, 20, 30, 40])) == "span below half the occupied band"
    assert airif.check_pilot_map(dict(cfg, pilot_bin=[-1, 100])) == "on DC"
    assert airif.check_pilot_map(dict(cfg, pilot_bin=[-150, -149, 100])) == "overlap"


@pytest.mark.parametrize("modulation", list(airif.BITS_PER_SYMBOL))
def test_float_receiver_noiseless(modulation):
    """The float receiver acquires and decodes a noiseless burst without a bit error."""
    rng = np.random.default_rng(modulation)
    cfg = airif.make_config(modulation=modulation, num_symbols=6)
    burst = airif.build_burst(cfg, rng)
    rx = channel.receive(burst, channel.Scenario(epsilon=-41.7, backoff_db=0), 4, rng, lead=500, tail=100)
    result = reference.Receiver(cfg).run(rx)
    errors = sum(int(np.sum(reference.hard_bits(s.llr) != b)) for s, b in zip(result.symbols, burst.bits))
    print(f"{airif.MODULATION_NAMES[modulation]}: start {result.start}, offset {result.epsilon:.4f}, "
          f"EVM {reference.evm_db(result, burst):.1f} dB, {errors} bit errors")
    assert result.start == 500
    assert abs(result.epsilon + 41.7) < 1e-6
    assert errors == 0


def test_float_target1():
    """The float receiver meets target 1 (N = 512, 10 dB, offsets over the full range)."""
    rng = np.random.default_rng(101)
    cfg = airif.make_config(num_symbols=1, modulation=airif.QPSK)
    count = 200 if FULL else 40
    missing = late = outside = 0
    for number in range(count):
        epsilon = stimulus.random_offset(cfg, rng, guaranteed=False)
        burst = airif.build_burst(cfg, rng)
        rx = channel.receive(burst, channel.Scenario(epsilon=epsilon, snr_db=10.0, backoff_db=0), 4, rng, lead=600, tail=50)
        result = reference.Receiver(cfg).run(rx)
        error = abs(result.epsilon - epsilon)
        wrapped = abs(error - 128) < 0.6
        missing += int(error > 0.5 and not wrapped)
        late += int(abs(result.start - 600) > 2)
        outside += int(abs(result.coarse - 600) > cfg["acq_window"] // 2 - 1)
        if number % 20 == 0:
            print(f"burst {number}: offset {epsilon:+.2f}, start error {result.start - 600}, coarse error {result.coarse - 600}")
    print(f"float target 1: {count} bursts, {missing} missing lock, {late} timed off by more than 2, "
          f"{outside} coarse starts outside the window")
    assert missing <= 0.01 * count
    assert late <= 0.01 * count


def test_float_target2():
    """The float fine estimate at 20 dB lies within 2 dB of the Cramer-Rao bound."""
    rng = np.random.default_rng(102)
    cfg = airif.make_config(num_symbols=1, modulation=airif.QPSK)
    count = 600 if FULL else 120
    errors = []
    for _ in range(count):
        epsilon = stimulus.random_offset(cfg, rng)
        burst = airif.build_burst(cfg, rng)
        rx = channel.receive(burst, channel.Scenario(epsilon=epsilon, snr_db=20.0, backoff_db=0), 4, rng, lead=600, tail=50)
        errors.append(reference.Receiver(cfg).run(rx).epsilon - epsilon)
    mse = float(np.mean(np.square(errors)))
    excess = 10 * np.log10(mse / reference.crb(512, 20.0, 4))
    print(f"float target 2: {count} bursts, {excess:.2f} dB above the bound (95% interval +-{1.96 * 4.34 * np.sqrt(2 / count):.2f} dB)")
    assert excess <= 2.0


FFT_SQNR_DB = {"uniform": 60.0, "tone": 60.0, "gauss": 55.0}


@pytest.mark.parametrize("log2", range(7, 12))
def test_fft_model_against_numpy(log2):
    """The FFT model meets the specification's SQNR table against numpy.fft."""
    rng = np.random.default_rng(log2)
    n_fft = 1 << log2
    t = np.arange(n_fft)
    for kind, bound in FFT_SQNR_DB.items():
        if kind == "uniform":
            x = rng.integers(-8192, 8192, n_fft) + 1j * rng.integers(-8192, 8192, n_fft)
        elif kind == "tone":
            x = np.round(8000 * np.exp(2j * np.pi * rng.integers(n_fft) * t / n_fft))
        else:
            x = np.clip(np.round(rng.normal(0, 1400, n_fft)), -8192, 8191) + 1j * np.clip(np.round(rng.normal(0, 1400, n_fft)), -8192, 8191)
        re, im, bins, e = fft.fft_frame(x.real.astype(np.int64), x.imag.astype(np.int64))
        want = np.fft.fft(x)[bins] / 2**e
        sqnr = 10 * np.log10(np.sum(np.abs(want) ** 2) / np.sum(np.abs(re + 1j * im - want) ** 2))
        print(f"N={n_fft} {kind}: exponent {e}, SQNR {sqnr:.1f} dB")
        assert sqnr >= bound
        assert sorted(bins) == list(range(n_fft))


def test_nco_error_bound():
    """Every derotated beat lies within the specification's bound of 2 x exp(-j phi)."""
    rng = np.random.default_rng(3)
    re = rng.integers(-2048, 2048, 8192)
    im = rng.integers(-2048, 2048, 8192)
    word = nco.freq_word(37.3, 512)
    out_re, out_im = nco.derotate(re, im, 2, 123456, word)
    phase = (123456 + (np.arange(8192) // 2) * word) % 2**32 * 2 * np.pi / 2**32
    error = np.abs(out_re + 1j * out_im - 2 * (re + 1j * im) * np.exp(-1j * phase))
    bound = 2 * np.abs(re + 1j * im) * (np.pi / 4096 + np.sqrt(2) / 16384) + 0.71
    print(f"largest derotator error {error.max():.2f} LSB")
    assert np.all(error <= bound)


def test_nco_phase_continuous_across_update():
    """An update applies at the next frame start and the phase there is what the old word reaches."""
    context = nco.Context()
    word = nco.freq_word(3.3, 256)
    start, freq = context.frame(True, 7, word, 1000)
    assert (start, freq) == (0, word)
    context.update(7, 12345)
    context.update(8, 999)
    start, freq = context.frame(False, 7, word, 1300)
    assert start == (300 * word) & nco.PHASE_MASK
    assert freq == (word + 12345) & nco.PHASE_MASK
    start, _ = context.frame(False, 7, word, 1600)
    assert start == (300 * word + 300 * (word + 12345)) & nco.PHASE_MASK


def test_demap_signs_match_max_log():
    """The fixed-point LLRs keep the sign of the float max-log LLRs."""
    rng = np.random.default_rng(4)
    for modulation, bits in airif.BITS_PER_SYMBOL.items():
        data = rng.integers(0, 2, 500 * bits)
        points = airif.map_bits(data, modulation) + 0.01 * (rng.standard_normal(500) + 1j * rng.standard_normal(500))
        lanes = demap.llr(np.round(points.real * 4096), np.round(points.imag * 4096), np.full(500, 400), modulation)
        exact = reference.max_log_llr(points, np.full(500, 25.0), modulation)
        clear = np.abs(exact) > 1.0
        assert np.all(np.sign(lanes[clear]) == np.sign(exact[clear]))
        assert np.all(np.abs(lanes) <= 31)


def test_record_decoder_resynchronizes():
    """A header before tlast discards the cut record; a header-only abort record stands alone."""
    decoder = RecordDecoder(logging.getLogger("test"))

    def header(burst, symbol, abort=0):
        return burst | symbol << 8 | abort << 36

    cut = AxiStreamFrame([header(3, 0), 1, 2, header(0, 0), 5, 6], tuser=[1, 0, 0, 1, 0, 0])
    decoder.feed(cut)
    decoder.feed(AxiStreamFrame([header(0, 1, abort=1)], tuser=[1]))
    assert decoder.cut == 1
    assert [r.key for r in decoder.records] == [(0, 0, 0), (0, 1, 1)]
    assert decoder.records[0].llr.shape == (2, 8)
    assert decoder.records[1].llr.shape == (0, 8)


def test_phase_noise_and_awgn_levels():
    """Phase noise has the requested rms power and AWGN the requested SNR."""
    rng = np.random.default_rng(5)
    phi = channel.phase_noise(200_000, -30.0, rng)
    assert abs(10 * np.log10(np.mean(phi**2)) + 30.0) < 0.5
    noisy = channel.awgn(np.zeros(200_000, dtype=complex), 10.0, rng)
    assert abs(10 * np.log10(np.mean(np.abs(noisy) ** 2)) + 10.0) < 0.1


def test_adc_codes_and_packing():
    re, im = channel.adc(np.array([0.0, 1.5, -1.5, 0.5 + 0.25j]))
    assert list(re) == [0, 2047, -2048, 1024] and list(im) == [0, 0, 0, 512]
    assert channel.unpack_sample(channel.pack_sample(-5, 7)) == (-5, 7)


# Bit-exact unit models


def test_ingress_dc_removal_and_freeze():
    """The DC state converges to a constant input, and a frozen stretch keeps one correction."""
    settle = 8 * 65536
    x = np.full(settle + 2000, 100, dtype=np.int64)
    frozen = np.zeros(len(x), dtype=bool)
    frozen[settle:] = True
    y, state, _ = ingress.dc_remove(x, frozen)
    print(f"DC output after {settle} samples {y[settle - 1]}, frozen state {state}")
    assert abs(y[settle - 1]) <= 1
    assert np.all(y[settle:] == y[settle])
    assert state == ingress.dc_remove(x[:settle], frozen[:settle])[1]

    # Check that one training block moves the rounded correction by less than one LSB
    y, _, _ = ingress.dc_remove(np.full(1024, 400, dtype=np.int64), np.zeros(1024, dtype=bool))
    print(f"correction after 1024 samples of 400: {400 - y[-1]}")
    assert 400 - y[-1] <= 7


def test_ingress_power_and_agc():
    """A full-scale tone reads about 32,700, and the AGC steps follow the rule table."""
    t = np.arange(512)
    re = np.round(2047 * np.cos(2 * np.pi * t / 16)).astype(np.int64)
    im = np.round(2047 * np.sin(2 * np.pi * t / 16)).astype(np.int64)
    power = ingress.power_windows(re, im)
    print(f"full-scale tone power {power}")
    assert np.all(np.abs(power - 32700) < 300)
    assert [ingress.agc_step(64, p, 1000) for p in (4000, 1250, 249, 749, 1000)] == [60, 63, 68, 65, 64]
    assert ingress.agc_step(126, 0, 1000) == 127 and ingress.agc_step(2, 5000, 1000) == 0


def test_detect_metric_against_float():
    """M16 lies within 1% of full scale of the exact 4 |P|^2 / E^2."""
    rng = np.random.default_rng(6)
    energy = rng.integers(1, 1 << 28, 2000)
    bound = energy // 2
    p_re = (rng.uniform(-1, 1, 2000) * bound / 1.5).astype(np.int64)
    p_im = (rng.uniform(-1, 1, 2000) * bound / 1.5).astype(np.int64)
    m16 = detect.metric(p_re, p_im, energy)
    exact = 4 * (p_re.astype(float) ** 2 + p_im.astype(float) ** 2) / energy.astype(float) ** 2 * 65536
    print(f"largest metric error {np.max(np.abs(m16 - exact)):.1f} of 65536")
    assert np.all(np.abs(m16 - exact) < 656)
    assert detect.metric([0], [0], [0])[0] == 0


def noiseless_stream(cfg, epsilon, lead=700, seed=7, snr_db=None):
    rng = np.random.default_rng(seed)
    return stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=snr_db)], 4, rng, gap=lead, tail=300)


def test_detect_candidate_on_clean_burst():
    """A clean burst raises one candidate whose coarse start is inside the acquisition window."""
    cfg = airif.make_config(num_symbols=2)
    stream = noiseless_stream(cfg, 12.25)
    y_re = [np.asarray(v) for v in stream.re]
    y_im = [np.asarray(v) for v in stream.im]
    corr = detect.correlate(y_re, y_im, 512)
    count = stream.length
    candidates, alarms = detect.plateau(corr, np.full(count, 512), np.full(count, cfg["det_threshold"]), np.full(count, cfg["det_plateau"]))
    print(f"candidates {candidates}, false alarms {alarms}")
    assert len(candidates) == 1 and not alarms
    assert abs(candidates[0].coarse_start - 700) <= cfg["acq_window"] // 2 - 1


def train_candidates(cfg, num_antennas, bursts, gap, seed):
    """Candidates and false alarms of the detector model over a train of QPSK bursts at 35 dB."""
    rng = np.random.default_rng(seed)
    n_fft = airif.fft_size(cfg)
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=35.0) for _ in range(bursts)]
    stream = stimulus.burst_stream([cfg] * bursts, scenarios, num_antennas, rng, gap=gap, tail=3 * n_fft, lead=3 * n_fft)
    corr = detect.correlate(stream.re, stream.im, n_fft)
    count = stream.length
    candidates, alarms = detect.plateau(corr, np.full(count, n_fft), np.full(count, cfg["det_threshold"]),
                                        np.full(count, cfg["det_plateau"]))
    return candidates, alarms, [placed.start for placed in stream.bursts]


def test_detect_rearms_after_tone():
    """A CW tone holds the plateau without a candidate, and the detector rearms for the burst after it."""
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=40, pilot_bin=[-40, 39], num_symbols=2)
    rng = np.random.default_rng(3)
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=5.2, snr_db=30.0)], 4, rng, gap=3000, tail=600)

    # Add a tone over vectors 200 to 1499 of every antenna
    t = np.arange(stream.length)
    for a in range(4):
        tone_re, tone_im = channel.adc(np.where((t >= 200) & (t < 1500), 0.25 * np.exp(2j * np.pi * 0.0371 * t + 1j * a), 0))
        stream.re[a] = stream.re[a] + tone_re
        stream.im[a] = stream.im[a] + tone_im
    corr = detect.correlate(stream.re, stream.im, 128)
    count = stream.length
    candidates, alarms = detect.plateau(corr, np.full(count, 128), np.full(count, cfg["det_threshold"]),
                                        np.full(count, cfg["det_plateau"]))
    print(f"tone metric up to {corr.m16[200:1500].max()}, candidates {candidates}, false alarms {alarms}")
    assert corr.m16[400:1500].min() >= cfg["det_threshold"]
    assert len(candidates) == 1 and not alarms
    assert abs(candidates[0].coarse_start - stream.bursts[0].start) <= cfg["acq_window"] // 2 - 1


@pytest.mark.parametrize("case", ["narrow_2048", "back_to_back_1024"])
def test_detect_candidate_waits_for_apex(case):
    """Weak stretches of a narrow band and a burst right after another raise no candidate before the apex."""
    if case == "narrow_2048":
        cfg = airif.make_config(fft_log2=11, cp_len=256, occ_half=32, pilot_bin=[-32, 31], modulation=airif.QPSK,
                                num_symbols=2)
        candidates, alarms, starts = train_candidates(cfg, 4, 2, 2048 + 256, 3)
    else:
        cfg = airif.make_config(fft_log2=10, cp_len=128, occ_half=123, pilot_bin=[-123, -75, -27, 26, 74, 122],
                                modulation=airif.QPSK, num_symbols=1, ant_mask=1)
        candidates, alarms, starts = train_candidates(cfg, 1, 6, 0, 6)
    n_fft = airif.fft_size(cfg)
    hold = detect.hold_vectors(n_fft)
    errors = [c.coarse_start - s for c, s in zip(candidates, starts)]
    delays = [c.time - (s + 2 * n_fft - 1) for c, s in zip(candidates, starts)]
    print(f"{case}: coarse-start errors {errors}, candidates {delays} vectors after the apex, false alarms {alarms}")
    assert len(candidates) == len(starts) and not alarms
    assert all(abs(e) <= cfg["acq_window"] // 2 - 1 for e in errors)
    assert all(c.time - c.peak_time >= hold for c in candidates)
    assert all(d <= hold + 4 for d in delays)


def test_acq_transform_against_numpy():
    """The engine's N/2-point transform matches numpy.fft / 2^(n-1) in bit-reversed order within 4 LSB."""
    rng = np.random.default_rng(8)
    for n in (7, 9, 11):
        half = 1 << (n - 1)
        x = rng.integers(-8000, 8000, (2, half)) + 1j * rng.integers(-8000, 8000, (2, half))
        re, im = acq.sdf_transform(x.real.astype(np.int64), x.imag.astype(np.int64), n)
        want = np.fft.fft(x, axis=1)[:, acq.bitrev(np.arange(half), n - 1)] / 2 ** (n - 1)
        error = np.max(np.abs(re + 1j * im - want))
        print(f"n={n}: largest transform error {error:.2f} LSB")
        assert error < 4


@pytest.mark.parametrize("epsilon", [0.0, 12.25, -63.75, 127.5, -127.5])
def test_acq_and_fine_on_clean_burst(epsilon):
    """A clean burst gives the exact start, the nearest grid point and a fine offset within 0.01."""
    cfg = airif.make_config(num_symbols=1)
    stream = noiseless_stream(cfg, epsilon)
    v_re = np.array([acq.capture(v) for v in stream.re])
    v_im = np.array([acq.capture(v) for v in stream.im])
    result = acq.acquire(v_re, v_im, 703, 9, 16, 0x4000)
    estimate = fine.estimate(*acq.pairs(v_re, v_im, result.start, 9), result.coarse_offset, 9)
    found = estimate.freq * 512 / 2**32
    print(f"offset {epsilon}: start {result.start}, m {result.coarse_offset}, metric {result.peak_metric}, fine {found:.4f}")
    assert result.locked and result.start == 700
    assert abs(result.coarse_offset / 2 - epsilon) <= 0.25 or abs(abs(result.coarse_offset / 2 - epsilon) - 256) <= 0.25
    assert estimate.in_range
    assert abs((found - epsilon + 128) % 256 - 128) < 0.01


def test_chest_noise_variance_and_estimate():
    """Noise variance within 0.5 dB of the truth and the estimate within 2 LSB of the channel at high SNR."""
    rng = np.random.default_rng(9)
    cfg = airif.make_config()
    n_fft = 512
    known = airif.ces_values(cfg)
    bins = airif.occupied(cfg) % n_fft
    gain = 4000 * np.exp(1j * rng.uniform(0, 2 * np.pi, 4))
    sigma = 60.0
    frames = []
    for rotation in (0.0, 0.15):
        re = np.zeros((4, n_fft), dtype=np.int64)
        im = np.zeros((4, n_fft), dtype=np.int64)
        for a in range(4):
            value = 4 * gain[a] * known * np.exp(1j * rotation) + 2 * sigma * (rng.standard_normal(400) + 1j * rng.standard_normal(400)) / np.sqrt(2)
            re[a, bins] = np.round(value.real)
            im[a, bins] = np.round(value.imag)
        frames.append((re, im, [0, 0, 0, 0], 0xF))
    bank = chest.estimate(frames[0], frames[1], dict(cfg, smooth_span=1), 4)
    truth = (2 * sigma) ** 2 / 16
    ratio = 10 * np.log10(bank.variance / truth)
    print(f"noise variance {bank.variance}, truth {truth:.0f}, error {ratio} dB, rotation {bank.angle / 2**32 * 2 * np.pi:.4f} rad")
    assert np.all(np.abs(ratio) < 0.5)
    assert abs(bank.angle / 2**32 * 2 * np.pi - 0.15) < 0.01
    error = np.abs(bank.h_re + 1j * bank.h_im - gain[:, None])
    assert np.mean(error) < sigma / 2
    assert bank.noise_code[0] == chest.noise_code(bank.variance[0])
    assert chest.noise_code(2047) == 2047 and chest.noise_code(2048) == (1 << 11) | 1024


def flat_estimate(cfg, gain, span):
    """Estimate of antenna 0 for a flat channel seen through windows that start 4 samples early."""
    n_fft = airif.fft_size(cfg)
    k = airif.occupied(cfg)
    value = 4 * gain * airif.ces_values(cfg) * np.exp(-2j * np.pi * 4 * k / n_fft)
    re = np.zeros((4, n_fft), dtype=np.int64)
    im = np.zeros((4, n_fft), dtype=np.int64)
    re[0, k % n_fft] = np.round(value.real)
    im[0, k % n_fft] = np.round(value.imag)
    frame = (re, im, [0, 0, 0, 0], 0x1)
    bank = chest.estimate(frame, frame, dict(cfg, smooth_span=span, ant_mask=0x1), 4)
    return bank.h_re[0], bank.h_im[0]


def test_chest_smoothing_keeps_flat_channel():
    """With the advance ramp removed, every span leaves a flat channel within 8 LSB (3 below 2^13) of span 1."""
    for log2 in range(7, 12):
        n_fft = 1 << log2
        cfg = airif.make_config(fft_log2=log2, occ_half=7 * n_fft // 16 - 1, pilot_bin=[-n_fft // 4, n_fft // 4])
        for magnitude, bound in ((32000, 8), (8000, 3)):
            gain = magnitude * np.exp(0.7j)
            base_re, base_im = flat_estimate(cfg, gain, 1)
            worst = 0
            for span in (3, 5, 7):
                h_re, h_im = flat_estimate(cfg, gain, span)
                worst = max(worst, int(np.max(np.abs(h_re - base_re))), int(np.max(np.abs(h_im - base_im))))
            print(f"N={n_fft}, magnitude {magnitude}: largest smoothing error {worst} LSB")
            assert worst <= bound

    # Check the phasor table against the exact rounding
    for k in range(-1023, 1024, 7):
        m = (4 * k) % 2048
        assert chest.ramp_phasor(k, 11, 3) == (round(16384 * np.cos(2 * np.pi * m / 2048)), round(16384 * np.sin(2 * np.pi * m / 2048)))
    assert chest.ramp_phasor(-5, 9, 1) == (16384, 0)


def test_eq_energy_not_saturated():
    """An antenna whose D_a passes 2^32 keeps its exact energy, and x stays Z/D."""
    h_re = np.array([[30000, -20000]] + [[0, 0]] * 3, dtype=np.int64)
    h_im = np.array([[-12000, 25000]] + [[0, 0]] * 3, dtype=np.int64)
    y_re = 4 * h_re
    y_im = 4 * h_im
    weights = [eq.weight(640)] * 4
    z_re, z_im, d = eq.combine(y_re, y_im, [0] * 4, h_re, h_im, [0] * 4, weights, [0])
    energy = h_re[0].astype(object) ** 2 + h_im[0].astype(object) ** 2
    exact = [(int(e) * weights[0].q) >> (weights[0].w + 4) for e in energy]
    print(f"D {list(d)}, Z {list(z_re)}")
    assert list(d) == exact and min(exact) >= 1 << 32
    x_re, x_im, rel = eq.divide(z_re, z_im, d)
    assert np.all(np.abs(x_re - 4096) <= 2) and np.all(np.abs(x_im) <= 2)
    assert np.all(rel == 65535)


def test_eq_division_error_bound():
    """x stays within 2 LSB of Z/D and the corrected value within 4 LSB of x c."""
    rng = np.random.default_rng(10)
    d = rng.integers(1 << 12, 1 << 33, 500)
    x = (rng.uniform(-3.9, 3.9, 500) + 1j * rng.uniform(-3.9, 3.9, 500))
    z_re = np.array([int(v) for v in np.round(x.real * d)], dtype=object)
    z_im = np.array([int(v) for v in np.round(x.imag * d)], dtype=object)
    x_re, x_im, rel = eq.divide(z_re, z_im, np.array([int(v) for v in d], dtype=object))
    exact = (z_re.astype(float) + 1j * z_im.astype(float)) / d * 4096
    error = np.max(np.abs(x_re + 1j * x_im - exact))
    print(f"largest division error {error:.2f} LSB")
    assert error <= 2 * np.sqrt(2)
    assert np.all(rel == np.minimum(d >> 8, 65535))
    angle = 0.7
    c = np.round(16384 * np.exp(-1j * angle))
    out_re, out_im = eq.correct(x_re, x_im, int(c.real), int(c.imag), 0, np.arange(500))
    rotated = (x_re + 1j * x_im) * np.exp(-1j * angle)
    error = np.max(np.abs(out_re + 1j * out_im - rotated))
    print(f"largest correction error {error:.2f} LSB")
    assert error <= 4


def test_eq_weight_scale():
    """q_w 2^(-16-w) is within 0.1% of 1 / sigma^2 for every mantissa and exponent."""
    for code in (1, 17, 1023, 2047, (3 << 11) | 1500, (20 << 11) | 1024):
        sigma2 = (code & 2047) * 2.0 ** (code >> 11)
        weight = eq.weight(code)
        value = weight.q * 2.0 ** (-16 - weight.w)
        assert abs(value * sigma2 - 1) < 1e-3, (code, value * sigma2)


def test_track_phase_and_snr():
    """The common phase is found within 1e-3 rad and the SNR code within 0.1 dB of the exact ratio."""
    rng = np.random.default_rng(11)
    angle = -1.1
    p = 1 - 2 * int(airif.prbs(4)[3])
    pilot = 3000 * np.exp(1j * angle)
    lower = p * pilot + 30 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
    upper = -p * pilot + 30 * (rng.standard_normal(8) + 1j * rng.standard_normal(8))
    lower, upper = np.round(lower), np.round(upper)
    corr = track.correction(lower.real, lower.imag, upper.real, upper.imag, 3)
    measured = corr.angle / 2**32 * 2 * np.pi
    expected = np.angle(p * np.sum(lower - upper))
    phasor = (corr.cpe_cos + 1j * corr.cpe_sin) / 16384
    print(f"angle {measured:.5f} rad against {expected:.5f}, phasor {phasor:.4f}, SNR code {corr.snr}")
    assert abs(measured - expected) < 1e-3
    assert abs(phasor - np.exp(-1j * expected)) < 2e-3
    delta = np.sum(np.abs(lower - upper) ** 2)
    total = np.sum(np.abs(lower + upper) ** 2)
    exact = 10 * np.log10((delta - total) / (2 * total))
    assert abs(corr.snr / 4 - exact) <= 0.1 + 0.125
    assert track.snr_code(5, 10) == 0 and track.snr_code(10, 0) == 255


def test_track_zero_pilot_sum():
    """An all-zero pilot sum gives angle 0 and exactly the phasor (16384, 0)."""
    corr = track.correction([5, -7], [2, 3], [5, -7], [2, 3], 0)
    print(f"angle {corr.angle}, phasor ({corr.cpe_cos}, {corr.cpe_sin})")
    assert (corr.angle, corr.cpe_cos, corr.cpe_sin) == (0, 16384, 0)


def test_detect_restart_soon_after_refill():
    """A restart without refill less than N vectors after a refill waits for the refilled line."""
    n_fft = 128
    rng = np.random.default_rng(13)
    y = [rng.integers(-900, 900, 2000) for _ in range(4)]
    refill, restart = 300, 350
    corr = detect.correlate(y, y, n_fft, [(0, True), (refill, True), (restart, False)])
    first_valid = int(np.argmax(corr.valid[restart:])) + restart
    print(f"refill at {refill}, restart at {restart}, window valid from {first_valid}")
    assert first_valid == refill + 2 * n_fft - 1
    assert not corr.valid[refill : refill + 2 * n_fft - 1].any()

    # Check the sums restart at r while the terms of the refilled line stay zero
    alone = detect.correlate(y, y, n_fft, [(restart, False)], fill=refill)
    assert np.array_equal(alone.m16[first_valid:], corr.m16[first_valid:])


def test_ingress_freeze_latency():
    """The first frozen sample is the one 29 clocks after the last sample of the candidate vector."""
    period, num_active, candidate = 4, 4, 1000
    first = receiver.last_sample_clock(candidate, period, num_active) + ingress.FREEZE_LAG_CLOCKS
    frozen = ingress.active_mask(1100, 0, period, [(first, 10**9)])
    print(f"candidate vector {candidate}: first frozen sample of antenna 0 in vector {int(np.argmax(frozen))}")
    assert first == period * candidate + num_active - 1 + 29
    assert int(np.argmax(frozen)) == candidate + 8


def test_ingress_release_latency():
    """After a burst the DC update resumes 3 clocks after the last sample of its last useful vector."""
    rng = np.random.default_rng(13)
    cfg = airif.make_config(num_symbols=2, modulation=airif.QPSK)
    n_fft, cp, period = airif.fft_size(cfg), cfg["cp_len"], cfg["sample_period"]
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=5.0, snr_db=30.0)], 4, rng)
    traces, _, _, antennas, intervals = receiver.Receiver().front_end(stream.re, stream.im, [(0, cfg)])
    start = stream.bursts[0].start
    assert traces[0].start == start

    # Place the last useful vector with e(S - 1) of the sequencer
    last_vector = start + 2 * n_fft + (cfg["num_symbols"] + 2) * (n_fft + cp) - 1
    last_clock = period * last_vector + len(antennas) - 1
    print(f"last useful vector {last_vector}, its last sample at clock {last_clock}, freeze ends at clock {intervals[0][1]}")
    assert intervals[0][1] == last_clock + 3

    # Check which sample of the next vector updates first
    updating = [not ingress.active_mask(last_vector + 2, a, period, intervals[:1])[last_vector + 1] for a in range(len(antennas))]
    print(f"samples of vector {last_vector + 1} that update the DC state: {updating}")
    assert updating == [False, False, True, True]

def test_receiver_end_to_end():
    """run_stream returns one whole record per data symbol of each burst, and decodes with the DC update held off."""
    rng = np.random.default_rng(12)
    cfg = airif.make_config(num_symbols=3, modulation=airif.QAM16)
    stream = stimulus.burst_stream([cfg, cfg], [channel.Scenario(epsilon=-20.4, snr_db=30.0)] * 2, 4, rng)
    for label, options in (("spec", None), ("DC update off", receiver.Options(freeze_lag=-(10**9)))):
        run = receiver.run_stream(stream.re, stream.im, cfg, options)
        keys = [(r.header["burst_id"], r.header["symbol"]) for r in run.records]
        assert keys == [(b, s) for b in range(2) for s in range(3)]
        errors = 0
        for record in run.records:
            sent = stream.bursts[record.header["burst_id"]].burst.bits[record.header["symbol"]].reshape(-1, 4)
            errors += int(np.count_nonzero((record.llr < 0) != sent))
            assert record.header["tag"] == cfg["tag"]
        starts = [t.start for t in run.bursts]
        print(f"{label}: starts {starts}, bit errors {errors}")
        assert starts == [p.start for p in stream.bursts]
        if options is not None:
            assert errors == 0


def guard_front_end(re, im, cfg, lock_threshold=receiver.DEFAULT_LOCK_THRESHOLD, final_vectors=None):
    options = receiver.Options(lock_threshold=lock_threshold, num_antennas=len(re), final_vectors=final_vectors)
    rx = receiver.Receiver(options)
    traces, _, _, _, _ = rx.front_end(re, im, [(0, cfg)])
    locks = [t for t in traces if t.acq.locked]
    for t in locks:
        print(f"lock at {t.acq.start}, detector metric {t.candidate.peak_metric}, acquisition metric {t.acq.peak_metric}, "
              f"admitted {t.admitted}, refused {t.refused}, kept {t.kept}, cause {t.cause}")
    return locks


@pytest.mark.parametrize("closed", [False, True])
def test_lock_guard_refuses_own_symbols(closed):
    """A weak lock in a burst's own data symbols is refused, also after the burst's last record has left.

    The four-tap channel pulls the burst's acquisition metric down to less than twice the own lock's, so
    only the detector metrics of the two candidates tell them apart.
    """
    rng = np.random.default_rng(1498)
    lower, upper = -32 + int(rng.integers(0, 3)), 31 - int(rng.integers(0, 3))
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=32, pilot_bin=[lower, upper], modulation=airif.QPSK,
                            smooth_span=1, num_symbols=4, det_threshold=0x2000)
    scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=float(rng.uniform(25, 60)), multipath=True)
    stream = stimulus.burst_stream([cfg], [scenario], 4, rng, gap=384, tail=600)
    end = receiver.symbol_end(stream.bursts[0].start, cfg, cfg["num_symbols"] - 1)
    locks = guard_front_end(stream.re, stream.im, cfg, 0x2000, {0: end + 1} if closed else None)
    assert len(locks) == 2
    burst, own = locks
    print(f"detector metrics {own.candidate.peak_metric} of {burst.candidate.peak_metric}, "
          f"acquisition metrics {own.acq.peak_metric} of {burst.acq.peak_metric}")
    assert own.done_vector > end + 1
    assert burst.admitted and burst.start == stream.bursts[0].start and burst.kept is None
    assert own.fine.in_range and own.refused and not own.admitted
    assert own.acq.start - burst.start >= 5 * 128 // 2 and own.acq.start + 128 < end
    assert 2 * own.candidate.peak_metric < burst.candidate.peak_metric
    assert 2 * own.acq.peak_metric >= burst.acq.peak_metric


def test_lock_guard_admits_strong_burst_in_data():
    """A burst 6 dB stronger that starts inside the data symbols of another locks with over half its metric and preempts it."""
    rng = np.random.default_rng(5)
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=40, pilot_bin=[-40, 39], modulation=airif.QPSK,
                            smooth_span=1, num_symbols=6)
    first, second = airif.build_burst(cfg, rng), airif.build_burst(cfg, rng)
    lead = 384
    later = lead + 2 * 128 + 3 * 144 + 50
    length = later + len(second.samples) + 600
    weak = channel.receive(first, channel.Scenario(epsilon=7.3, snr_db=40.0, backoff_db=18.0), 4, rng, lead=lead,
                           tail=length - lead - len(first.samples))
    strong = channel.receive(second, channel.Scenario(epsilon=-11.6, backoff_db=12.0), 4, rng, lead=later, tail=600)
    codes = [channel.adc(weak[a] + strong[a]) for a in range(4)]
    locks = guard_front_end([c[0] for c in codes], [c[1] for c in codes], cfg)
    assert [(t.start, t.admitted) for t in locks] == [(lead, True), (later, True)]
    old, new = locks
    print(f"detector metrics {new.candidate.peak_metric} of {old.candidate.peak_metric}")
    assert 2 * new.candidate.peak_metric >= old.candidate.peak_metric
    assert (old.kept, old.cause) == (1, receiver.CAUSE_PREEMPTION)


def test_lock_guard_admits_burst_after_record():
    """A much weaker burst right after the record locks a few vectors inside the record's last symbol and is admitted.

    The burst is 31 dB below the record and 4 dB above the noise. The record's last samples pull its
    lock early, and its detector metric is less than half of the record's, so only the exception for
    the last N vectors of the record's last symbol admits it.
    """
    rng = np.random.default_rng(7)
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=40, pilot_bin=[-40, 39], modulation=airif.QPSK,
                            smooth_span=1, num_symbols=6, det_threshold=0x2000, det_plateau=8)
    first, second = airif.build_burst(cfg, rng), airif.build_burst(cfg, rng)
    lead = 384
    end = receiver.symbol_end(lead, cfg, cfg["num_symbols"] - 1)
    later = end + 1
    length = later + len(second.samples) + 600
    strong = channel.receive(first, channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=35.0), 4, rng,
                             lead=lead, tail=length - lead - len(first.samples))
    weak = channel.receive(second, channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), backoff_db=12.0 + 31.0), 4, rng,
                           lead=later, tail=600)
    codes = [channel.adc(strong[a] + weak[a]) for a in range(4)]
    locks = guard_front_end([c[0] for c in codes], [c[1] for c in codes], cfg, 0x2000)
    assert [t.admitted for t in locks] == [True, True]
    record, late = locks
    assert record.start == lead

    # Check the lock that lands in the record's last N vectors with less than half its detector metric
    print(f"late burst at {later} locks at {late.start}, detector metrics {late.candidate.peak_metric} of "
          f"{record.candidate.peak_metric}")
    assert end - 128 <= late.start <= end
    assert 2 * late.candidate.peak_metric < record.candidate.peak_metric
    assert late.start - record.start >= 5 * 128 // 2
    assert (record.kept, record.cause) == (cfg["num_symbols"] - 1, receiver.CAUSE_PREEMPTION)


def drop_stream(cfg, rng, late=None, clip=None):
    """One burst on four antennas with an antenna late from a vector, or a run of full-scale samples."""
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=3.2, snr_db=35.0)], 4, rng)
    if clip is not None:
        antenna, first, count = clip
        stream.re[antenna][first : first + count] = ingress.SAMPLE_MAX
        stream.im[antenna][first : first + count] = ingress.SAMPLE_MAX
    substituted = None
    if late is not None:
        antenna, first = late
        stream.re[antenna][first:] = 0
        stream.im[antenna][first:] = 0
        substituted = {antenna: [(first, None)]}
    return stream, substituted


def window_end(start, cfg, symbol):
    """Last vector of the FFT window of data symbol `symbol`, four samples before the symbol's end."""
    return receiver.symbol_end(start, cfg, symbol) - 4


@pytest.mark.parametrize("where", [-40, -1, 0, 1])
def test_combining_set_at_last_sample(where):
    """An antenna late at or before the last vector of a data frame leaves that frame, and one late after it stays."""
    rng = np.random.default_rng(21)
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=52, pilot_bin=[-50, -20, 10, 40], num_symbols=4,
                            modulation=airif.QAM16, det_plateau=8)
    clean, _ = drop_stream(cfg, np.random.default_rng(21))
    start = clean.bursts[0].start
    vector = window_end(start, cfg, 1) + where
    stream, substituted = drop_stream(cfg, rng, late=(2, vector))
    run = receiver.run_stream(stream.re, stream.im, cfg, receiver.Options(substituted=substituted))
    trace = run.bursts[0]
    assert trace.start == start
    flags = [r.header["ant_drop"] for r in run.records]
    sets = [s.ant_use for s in trace.symbols]
    print(f"antenna 2 late at vector {vector} ({where:+d} from the window end of data symbol 1): drop vectors "
          f"{trace.drops}, flags {flags}, sets {[hex(m) for m in sets]}")
    assert trace.drops == [None, None, vector, None]
    first = 1 if where <= 0 else 2
    assert flags == [int(d >= first) for d in range(4)]
    assert sets == [0xF if d < first else 0xB for d in range(4)]

    # Check that the frame that loses the antenna decodes from the three others
    sent = stream.bursts[0].burst.bits[first].reshape(-1, 4)
    assert np.count_nonzero((run.records[first].llr < 0) != sent) == 0


def test_clip_drop_vector():
    """A clip drop counts from the sample that takes the antenna past the limit, at any place in the frame."""
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=52, pilot_bin=[-50, -20, 10, 40], num_symbols=4,
                            modulation=airif.QAM16, det_plateau=8)
    clean, _ = drop_stream(cfg, np.random.default_rng(22))
    start = clean.bursts[0].start
    crossing = window_end(start, cfg, 2) - 30
    limit = receiver.DEFAULT_CLIP_LIMIT
    stream, _ = drop_stream(cfg, np.random.default_rng(22), clip=(1, crossing - limit, 20))
    run = receiver.run_stream(stream.re, stream.im, cfg)
    trace = run.bursts[0]
    print(f"clipped run from vector {crossing - limit}: drop vectors {trace.drops}, "
          f"sets {[hex(s.ant_use) for s in trace.symbols]}")
    assert trace.drops == [None, crossing, None, None]
    assert [s.ant_use for s in trace.symbols] == [0xF, 0xF, 0xD, 0xD]


def test_late_before_start_leaves_every_frame():
    """An antenna late before the burst's candidate leaves both CES frames and every data frame."""
    cfg = airif.make_config(fft_log2=7, cp_len=16, occ_half=52, pilot_bin=[-50, -20, 10, 40], num_symbols=3,
                            modulation=airif.QAM16, det_plateau=8)
    clean, _ = drop_stream(cfg, np.random.default_rng(23))
    start = clean.bursts[0].start
    stream, substituted = drop_stream(cfg, np.random.default_rng(23), late=(3, start + 100))
    run = receiver.run_stream(stream.re, stream.im, cfg, receiver.Options(substituted=substituted))
    trace = run.bursts[0]
    print(f"antenna 3 late from vector {start + 100}: drop vectors {trace.drops}, flags "
          f"{[r.header['ant_drop'] for r in run.records]}")
    assert trace.drops == [None, None, None, start + 100]
    assert all(s.ant_use == 0x7 for s in trace.symbols)
    assert all(r.header["ant_drop"] for r in run.records)


def test_request_set_when_all_leave():
    """A frame in which every antenna would leave keeps the set it was requested with."""
    cfg = airif.make_config(fft_log2=7, cp_len=16, ant_mask=0x1, occ_half=52, pilot_bin=[-50, -20, 10, 40],
                            num_symbols=2, det_plateau=8)
    trace = receiver.BurstTrace(candidate=None, cfg=cfg, start=1000, drops=[1500])
    first = receiver.frame_first(1000, cfg, 1)
    request = receiver.request_vector(first, cfg)
    print(f"frame reads vectors {first} to {first + 127}, requested at {request}, antenna 0 drops at 1500")
    assert first < 1500 < request
    early = receiver.Receiver(receiver.Options(request_vectors={first: first + 60}))
    assert early.combining_set(trace, first, [0]) == [0]
    with pytest.raises(NotImplementedError):
        receiver.Receiver().combining_set(trace, first, [0])
