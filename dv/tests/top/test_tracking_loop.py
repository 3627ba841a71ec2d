"""Residual-offset loop, slope and window shift of hm_top on Verilator."""

from test_tracking import full_only, needs_loop, run_tracking

AREA = "trackloop"


def test_combined_snr():
    run_tracking("combined_snr", 0, "combined_snr", area=AREA)


@needs_loop
def test_update_period():
    run_tracking("update_period", 0, "update_period", area=AREA)


def test_pilot_span_ramp():
    run_tracking("pilot_span_ramp", 0, "pilot_span_ramp", area=AREA)


@needs_loop
def test_window_drift_scaled():
    run_tracking("window_drift", 0, "window_drift_128", area=AREA, HM_FFT_LOG2=7, HM_SYMBOLS=1023, HM_PPM=320)


@needs_loop
@full_only
def test_fullcount_window_drift_2048():
    run_tracking("window_drift", 0, "window_drift_2048", area=AREA, HM_FFT_LOG2=11, HM_SYMBOLS=1023, HM_PPM=20)
