"""Residual-offset loop, combined SNR and slope of hm_top on Verilator."""

from test_tracking import run_tracking


def test_combined_snr():
    run_tracking("combined_snr", 0, "combined_snr")


def test_update_period():
    run_tracking("update_period", 0, "update_period")


def test_pilot_span_ramp():
    run_tracking("pilot_span_ramp", 0, "pilot_span_ramp")

