"""Self-tests of the tracking models: landing rule, pair estimate, slope, closed loop against float64."""

import numpy as np
import pytest

from hm_model import airif, channel, nco, receiver, stimulus, track
from hm_model import float as reference


def small_config(**fields):
    fields.setdefault("num_symbols", 60)
    return airif.make_config(
        fft_log2=7, cp_len=32, occ_half=51, pilot_bin=[-45, -19, 6, 32], det_plateau=8, modulation=airif.QAM64, **fields
    )


def closed_loop_run(cfg, scenario, seed):
    rng = np.random.default_rng(seed)
    n_fft = airif.fft_size(cfg)
    stream = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=2 * n_fft + 600)
    run = receiver.run_stream(stream.re, stream.im, cfg, receiver.Options(num_antennas=4))
    trace = run.bursts[0]
    rx = [(np.asarray(r, dtype=float) + 1j * np.asarray(i, dtype=float)) / 2048.0 for r, i in zip(stream.re, stream.im)]
    epsilon = nco.signed_word(trace.freq) / 2**32 * n_fft
    ideal = reference.Receiver(cfg, landing=track.LANDING_SYMBOLS, spec=True).run(rx, start=trace.start, epsilon=epsilon)
    return stream, trace, ideal, epsilon


def evm_db(points, sent):
    error = sum(float(np.sum(np.abs(p - s) ** 2)) for p, s in zip(points, sent))
    power = sum(float(np.sum(np.abs(s) ** 2)) for s in sent)
    return 10 * np.log10(error / power)


def test_landing_rule():
    """An update lands on the data frame it names, with the phase continuous there."""
    context = nco.Context()
    word = nco.freq_word(3.3, 256)
    context.frame(True, 7, word, 1000)
    context.update(7, 4321, 3)
    start, freq = context.frame(False, 7, word, 1300, 0)
    assert freq == word
    for d, time in ((1, 1600), (2, 1900)):
        start, freq = context.frame(False, 7, word, time, d)
        assert freq == word
    start, freq = context.frame(False, 7, word, 2200, 3)
    assert start == (1200 * word) & nco.PHASE_MASK
    assert freq == (word + 4321) & nco.PHASE_MASK


def test_pair_estimate_within_bound():
    """f_i within 2^-12 of the float ratio limited to [-1, 1]."""
    rng = np.random.default_rng(3)
    worst = 0.0
    for _ in range(2000):
        d_re, d_im, s_re, s_im = (int(v) for v in rng.integers(-40000, 40000, 4))
        if rng.random() < 0.5:
            s_re, s_im = s_re // 20, s_im // 20
        f = track.pair_estimate(d_re, d_im, s_re, s_im)
        e = d_re * d_re + d_im * d_im
        exact = 0.0 if e == 0 else float(np.clip((s_re * d_re + s_im * d_im) / e, -1, 1))
        worst = max(worst, abs(f / 16384 - exact))
    print(f"largest pair-estimate error {worst * 4096:.2f} x 2^-12")
    assert worst <= 2**-12


def test_measured_slope_on_a_line():
    """A pure phase ramp across the pilots gives its slope within one LSB plus the CORDIC error."""
    pilots = [-45, -19, 6, 32]
    x = np.array([2 * k + 1 for k in pilots])
    for slope in (-300, -17, 0, 40, 512):
        phase = slope / 2**18 * x / 2
        deltas = [int(np.round(p * 2**16)) for p in phase - phase.mean()]
        measured = track.measured_slope(list(x), deltas)
        assert abs(measured - slope) <= 2, f"slope {slope}: measured {measured}"


def test_predicted_ramp_keeps_phase_at_dc():
    """A drifting slope on a pilot map off DC: from the second prediction the common phase is the phase at DC."""
    cfg = small_config(track_period=4)
    context = track.TrackContext(replay=1)
    lower_k = np.array(cfg["pilot_bin"])
    common_phase = 0.3
    for d in range(16):
        slope = 200 * (d + 1)
        polarity = 1 - 2 * int(track.POLARITY[d % 127])

        def pilot(k, sign):
            return np.round(sign * 3000 * polarity * np.exp(1j * (common_phase + 2 * np.pi * slope * k / 2**18)))

        lower, upper = pilot(lower_k, 1), pilot(lower_k + 1, -1)
        result = context.frame(cfg, 1, d, 0, 1000 + 160 * d, lower.real, lower.imag, upper.real, upper.imag)
        angle = result.correction.angle / 2**32 * 2 * np.pi
        print(f"symbol {d}: slope {slope}, applied {result.correction.slope}, residual {result.measured_slope}, phase {angle:.4f} rad")
        if d >= 2:
            assert abs(angle - common_phase) < 0.01
        if d >= 4:
            assert abs(result.correction.slope - slope) <= 8


def test_closed_loop_converges_like_float():
    """M = 2, 2% residual offset, no noise: one update per period and the commanded word settles as in float64."""
    cfg = small_config(track_period=2)
    scenario = channel.Scenario(epsilon=11.84, drift=0.02)
    _, trace, ideal, epsilon = closed_loop_run(cfg, scenario, 5)
    updates = [u for _, u, _ in trace.orders if u is not None]
    assert [u[1] for u in updates] == [d + 3 for d in range(1, 60, 2)]
    commanded = epsilon + np.cumsum([u[2] for u in updates]) / 2**32 * 128
    floating = np.array([c for _, c in ideal.commanded])
    truth = scenario.epsilon + scenario.drift
    print(f"residual after 5, 10, 29 periods: {np.abs(commanded[[4, 9, 28]] - truth)} (float {np.abs(floating[[4, 9, 28]] - truth)})")
    assert abs(commanded[-1] - truth) < 1e-3
    assert np.all(np.abs(commanded[10:] - floating[10:]) < 1e-3)


@pytest.mark.parametrize("seed", [1, 2])
def test_target3_model_against_float(seed):
    """Target 3's conditions at N = 128: the bit-exact closed loop within 0.3 dB of the float64 EVM from the same start."""
    cfg = small_config(track_period=4)
    scenario = channel.Scenario(epsilon=5.3 * seed, drift=0.02, phase_noise_db=-30.0, multipath=True, snr_db=30.0)
    stream, trace, ideal, _ = closed_loop_run(cfg, scenario, 10 + seed)
    sent = stream.bursts[0].burst.points
    fixed = evm_db([(s.corrected_re + 1j * s.corrected_im) / 4096 for s in trace.symbols], sent)
    floating = evm_db([s.points for s in ideal.symbols], sent)
    print(f"bit-exact model EVM {fixed:.2f} dB, float64 {floating:.2f} dB")
    assert abs(fixed - floating) <= 0.3


def monitor_without_design():
    """A derotator monitor with no simulator behind it, for feeding frames by hand."""
    import logging

    from hm_monitors import DerotatorMonitor, PhaseContext

    monitor = object.__new__(DerotatorMonitor)
    monitor.log = logging.getLogger("test")
    monitor.contexts = [PhaseContext(), PhaseContext()]
    monitor.errors, monitor.frames, monitor.updates, monitor.words = [], [], [], {}
    monitor.frames_checked = monitor.ignored_updates = 0
    return monitor


def feed_frame(monitor, desc, start_error=0, word_error=0):
    """Pass one two-antenna frame of 128 vectors through the monitor, derotated as hm_nco would with the given errors."""
    from hm_monitors import FRAME_BEAT_FIELDS

    frame = monitor.open_frame(desc)
    rng = np.random.default_rng(desc["symbol"] + 10 * desc["kind"])
    re, im = rng.integers(-2000, 2000, 256), rng.integers(-2000, 2000, 256)
    out_re, out_im = nco.derotate(re, im, 2, (frame.start + start_error) & nco.PHASE_MASK, (frame.freq + word_error) & nco.PHASE_MASK)
    for i in range(256):
        beat = dict(zip([f[0] for f in FRAME_BEAT_FIELDS], (int(i == 0), int(i == 255), i % 2, int(re[i]), int(im[i]))))
        frame.take_input(beat, monitor.EDGE_VECTORS)
        frame.take_output({"re": int(out_re[i]), "im": int(out_im[i]), "antenna": i % 2, "last": int(i == 255)}, monitor.EDGE_VECTORS)
    frame.out_desc = dict(desc, freq=nco.signed_word((frame.freq + word_error) & nco.PHASE_MASK))
    monitor.check_frame(frame)


def data_desc(kind, symbol, first_time, freq=1234567):
    return {"replay": 0, "burst_id": 3, "kind": kind, "symbol": symbol, "first_time": first_time, "freq": freq, "ant_use": 3}


def test_derotator_monitor_catches_a_phase_step():
    """The monitor passes a continuous phase across an update and flags a restart at 0 or a wrong word."""
    monitor = monitor_without_design()
    feed_frame(monitor, data_desc(0, 0, 1000))
    monitor.contexts[0].update({"replay": 0, "burst_id": 3, "symbol": 1, "delta": 777})
    feed_frame(monitor, data_desc(2, 0, 1200))
    feed_frame(monitor, data_desc(2, 1, 1400))
    assert monitor.errors == [], monitor.errors
    assert monitor.words[(0, 3, 2, 1)][0] == 1234567 + 777
    feed_frame(monitor, data_desc(2, 2, 1600), start_error=1 << 24)
    assert len(monitor.errors) == 1
    feed_frame(monitor, data_desc(2, 3, 1800), word_error=5)
    assert len(monitor.errors) >= 2


def test_update_period_check():
    """One update per period with symbol d + 3, in the clock of the correction of d."""
    from hm_monitors import check_update_periods

    corrections = [(100 * d, {"burst_id": 0, "replay": 0, "symbol": d}) for d in range(10)]
    good = [(100 * d, {"burst_id": 0, "replay": 0, "symbol": d + 3}) for d in (1, 3, 5, 7, 9)]
    assert check_update_periods(good, corrections, 0, 2, 10) == []
    late = [(clock + 1, u) for clock, u in good]
    assert check_update_periods(late, corrections, 0, 2, 10)
    missing = good[:2] + good[3:]
    assert check_update_periods(missing, corrections, 0, 2, 10)
