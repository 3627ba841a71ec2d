"""Window shift under sampling-clock drift of hm_top on Verilator."""

from test_tracking import full_only, run_tracking


def test_window_drift_scaled():
    run_tracking("window_drift", 0, "window_drift_128", HM_FFT_LOG2=7, HM_SYMBOLS=255, HM_PPM=320)


@full_only
def test_fullcount_window_drift_128():
    run_tracking("window_drift", 0, "window_drift_128_full", HM_FFT_LOG2=7, HM_SYMBOLS=1023, HM_PPM=320)


@full_only
def test_fullcount_window_drift_2048():
    run_tracking("window_drift", 0, "window_drift_2048", HM_FFT_LOG2=11, HM_SYMBOLS=1023, HM_PPM=20)
