"""Build hm_detect in its stimulus bench and measure the coarse-start error."""

import itertools
import json

import numpy as np
import pytest
from hm_model import detect
from hm_runner import BUILD, RTL, read_filelist, run_cocotb

from detect_stimulus import interleave, reset_stream, stream, tone_train, train, write_hex

HERE = __import__("pathlib").Path(__file__).resolve().parent
SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    *read_filelist("detect/detect.f"),
    HERE / "hm_detect_tb_wrap.sv",
]
AREA = "detect2/detect"


def test_detect_large():
    """N = 512, four antennas, 10 dB, 1,000 bursts with offsets over [-N/4, N/4)."""
    area = AREA
    folder = BUILD / area
    folder.mkdir(parents=True, exist_ok=True)
    fft_log2, antennas, bursts, snr_db = 9, 4, 1000, 10.0
    print(f"generating {bursts} bursts at N = {1 << fft_log2}, {antennas} antennas, {snr_db} dB")
    samples, starts, _ = stream(1 << fft_log2, (1 << fft_log2) // 16, antennas, bursts, snr_db, seed=2024)
    stimulus = folder / "stimulus.hex"
    length = write_hex(stimulus, samples)
    truth = dict(n=1 << fft_log2, fft_log2=fft_log2, antennas=antennas, mask=(1 << antennas) - 1,
                 snr_db=snr_db, acq_window=16, threshold=26214, plateau=16, starts=starts,
                 summary=str(folder / "summary.json"))
    truth_file = folder / "truth.json"
    truth_file.write_text(json.dumps(truth))
    print(f"wrote {length} samples, running the detector")
    run_cocotb(
        area=area,
        toplevel="hm_detect_tb_wrap",
        sources=SOURCES,
        test_module="detect_tb",
        testcase=["coarse_start_error", "restart_blinds_window"],
        plusargs=[f"+stimulus={stimulus}", f"+length={length}"],
        extra_env={"HM_DETECT_TRUTH": json.dumps(truth)},
    )
    print(json.loads((folder / "summary.json").read_text()))


def test_detect_windows():
    """The same run against every legal window, W = 8 to 16 (error within W/2 - 1 vectors)."""
    summary = json.loads((BUILD / AREA / "summary.json").read_text())
    for window in range(8, 17):
        count = summary["inside_window"][str(window)]
        print(f"{count} of {summary['bursts']} bursts within W = {window}")
        assert count >= 0.999 * summary["bursts"], f"W = {window} missed"


def test_detect_reset():
    """Reset inside a plateau, a sample in the first clock after release, a restart mid-vector."""
    folder = BUILD / AREA
    folder.mkdir(parents=True, exist_ok=True)
    fft_log2, antennas, snr_db = 9, 4, 10.0
    n = 1 << fft_log2
    print("generating three bursts with a reset inside the second one")
    samples, starts, constant_start, constant_length = reset_stream(n, n // 16, antennas, snr_db, seed=77)
    stimulus = folder / "reset_stimulus.hex"
    length = write_hex(stimulus, samples)
    truth = dict(n=n, fft_log2=fft_log2, antennas=antennas, mask=(1 << antennas) - 1, snr_db=snr_db,
                 threshold=26214, plateau=16, starts=starts, constant_start=constant_start,
                 constant_length=constant_length)
    print(f"wrote {length} samples, running the detector")
    run_cocotb(
        area=AREA,
        toplevel="hm_detect_tb_wrap",
        sources=SOURCES,
        test_module="detect_tb",
        testcase="reset_mid_plateau",
        plusargs=[f"+stimulus={stimulus}", f"+length={length}"],
        extra_env={"HM_DETECT_TRUTH": json.dumps(truth)},
    )


# Trains whose rising side is weak or stalls, as (log2 N, H, antennas, SNR, gap range, bursts, seed, CP, W): a
# narrow band at N = 2048, bursts that start right after the previous one at N = 2048 and 512, and a narrow
# band at 10 dB, where the weak stretches are buried in noise
TRAINS = {
    "narrow_2048": (11, 32, 4, 35.0, (2304, 4096), 4, 0, None, 16),
    "follow_2048": (11, 200, 1, 35.0, (0, 64), 10, 0, None, 16),
    "follow_512": (9, 32, 2, 35.0, (0, 512), 10, 2, None, 16),
    "narrow_512_10db": (9, 32, 1, 10.0, (576, 1024), 8, 2, None, 16),
    "narrow_1024_10db": (10, 35, 1, 10.0, (1152, 2048), 8, 0, None, 16),
    "follow_narrow_2048_10db": (11, 32, 4, 10.0, (0, 2048), 6, 0, None, 16),
}

# Trains where the entering pairs after the apex lean along P (H = 53 at CP = N/4, a symbol period apart) or the
# top of the triangle is flat (the widest band, and H = 123 back to back), checked against the smallest window
TRAINS.update({
    "lean_2048_cp512": (11, 53, 4, 30.0, (2560, 2560), 4, 0, 512, 8),
    "widest_2048_w8": (11, 895, 4, 32.0, (2304, 2304), 4, 2, 256, 8),
    "back_to_back_1024_w8": (10, 123, 1, 35.0, (0, 0), 8, 1, 183, 8),
})

# A train without noise at H = 100 and CP = N/4, a symbol period apart, where the peak quantity falls so slowly
# after the apex that a magnitude estimate whose error follows the angle of P puts the second burst 4 vectors late
TRAINS["lean_2048_cp512_h100"] = (11, 100, 4, None, (2560, 2560), 4, 3, 512, 8)
FULL_TRAINS = ("narrow_1024_10db", "follow_narrow_2048_10db")


@pytest.mark.parametrize("name", [pytest.param(n, marks=pytest.mark.full) if n in FULL_TRAINS else n for n in TRAINS])
def test_detect_candidate_window(name):
    """Coarse start within W/2 - 1 of the burst start where the correlation rises unevenly or has a flat top."""
    fft_log2, half, antennas, snr_db, gaps, bursts, seed, cp, window = TRAINS[name]
    n = 1 << fft_log2
    folder = BUILD / AREA
    folder.mkdir(parents=True, exist_ok=True)
    level = "no noise" if snr_db is None else f"{snr_db} dB"
    print(f"generating {bursts} bursts at N = {n}, H = {half}, {antennas} antennas, {level}")
    re, im, starts = train(fft_log2, half, antennas, snr_db, gaps, bursts, seed, cp=cp)
    stimulus = folder / f"{name}.hex"
    length = write_hex(stimulus, interleave(re, im))

    # Take the expected candidates from the detector model
    count = len(re[0])
    corr = detect.correlate(re, im, n)
    expected, alarms = detect.plateau(corr, np.full(count, n), np.full(count, 0x4000), np.full(count, 16))
    truth = dict(n=n, fft_log2=fft_log2, half=half, antennas=antennas, mask=(1 << antennas) - 1, snr_db=snr_db,
                 gaps=list(gaps), acq_window=window, threshold=0x4000, plateau=16, starts=starts, alarms=len(alarms),
                 expected=[(c.time, c.coarse_start, c.peak_metric) for c in expected])
    print(f"wrote {length} samples, the model raises {len(expected)} candidates, running the detector")
    run_cocotb(
        area=AREA,
        toplevel="hm_detect_tb_wrap",
        sources=SOURCES,
        test_module="detect_tb",
        testcase="candidate_in_window",
        plusargs=[f"+stimulus={stimulus}", f"+length={length}"],
        extra_env={"HM_DETECT_TRUTH": json.dumps(truth)},
    )


def test_detect_tone_then_burst():
    """A CW tone of 6N vectors at the burst level, 2N of noise, then one burst, N = 512, four antennas."""
    fft_log2, half, antennas, snr_db, seed = 9, 200, 4, 10.0, 1
    n = 1 << fft_log2
    folder = BUILD / AREA
    folder.mkdir(parents=True, exist_ok=True)
    print(f"generating a tone of {6 * n} vectors and a burst at N = {n}, {antennas} antennas, {snr_db} dB")
    re, im, tone_start, burst_start = tone_train(fft_log2, half, antennas, snr_db, 6 * n, 2 * n, seed)
    stimulus = folder / "tone_then_burst.hex"
    length = write_hex(stimulus, interleave(re, im))

    # Take the expected candidates from the detector model
    count = len(re[0])
    corr = detect.correlate(re, im, n)
    expected, alarms = detect.plateau(corr, np.full(count, n), np.full(count, 0x4000), np.full(count, 16))
    truth = dict(n=n, fft_log2=fft_log2, antennas=antennas, mask=(1 << antennas) - 1, snr_db=snr_db,
                 threshold=0x4000, plateau=16, tone_start=tone_start, tone_end=tone_start + 6 * n,
                 burst_start=burst_start, alarms=len(alarms),
                 expected=[(c.time, c.coarse_start, c.peak_metric) for c in expected])
    print(f"wrote {length} samples, the model raises {len(expected)} candidates, running the detector")
    run_cocotb(
        area=AREA,
        toplevel="hm_detect_tb_wrap",
        sources=SOURCES,
        test_module="detect_tb",
        testcase="tone_then_burst",
        plusargs=[f"+stimulus={stimulus}", f"+length={length}"],
        extra_env={"HM_DETECT_TRUTH": json.dumps(truth)},
    )


@pytest.mark.full
def test_detect_candidate_sweep():
    """Model sweep of the narrow bands at N = 512 to 2048, bursts apart and close, 10 and 35 dB."""
    from candidate_sweep import run_case

    cases = []
    for log2, half, antennas, snr_db, close in itertools.product((9, 10, 11), (32, 33, 34, 35, 36, 44), (1, 2, 4),
                                                                 (10.0, 35.0), (False, True)):
        n = 1 << log2
        gaps = (0, n) if close else (n + n // 8, 2 * n)
        cases.append((log2, half, antennas, snr_db, gaps, 5, 6, n // 8))
    bad = []
    for done, case in enumerate(cases, 1):
        _, (_, wide, missed, _, _) = run_case(case)
        if wide or missed:
            bad.append((case, wide, missed))
        if done % 20 == 0:
            print(f"{done} of {len(cases)} trains, {len(bad)} with a candidate outside the window")
    assert not bad, f"trains with a candidate outside the window: {bad}"
