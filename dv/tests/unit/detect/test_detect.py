"""Build hm_detect in its stimulus bench and measure the coarse-start error."""

import json

from hm_runner import BUILD, RTL, read_filelist, run_cocotb

from detect_stimulus import reset_stream, stream, write_hex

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
