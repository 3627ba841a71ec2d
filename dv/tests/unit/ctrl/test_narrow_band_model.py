"""NARROW_BAND rule against the receiver model."""

import ctrl_model as model
from narrow_band_sweep import run_case

RESET_SETTING = (0x4000, 16)
BURSTS = 10


def train(half, pairs, snr):
    """Outcome of one train of bursts at N = 128 with pairs at both band edges."""
    result = run_case((7, half, pairs, "edge", RESET_SETTING, snr, 0, BURSTS))
    print(f"H={half} P={pairs} {snr} dB: {result['repeated']} of {BURSTS} bursts admitted again, "
          f"{result['locks']} data-symbol locks, lock metric up to {result['metric']}", flush=True)
    return result


def test_rejected_band_locks_on_data():
    """The set that the rule rejects preempts its own bursts in the model."""
    result = train(4, 2, 35.0)
    assert result["bins"] == [-4, 3]
    assert result["repeated"] > 0
    cfg = model.Config(occ_half=4, pilot_pairs=2, pilot_bin=[3, -4] + [0] * 14)
    assert model.validate(cfg, model.LARGE) == model.NARROW_BAND


def test_narrowest_legal_band_is_clean():
    """The narrowest legal band admits every burst once."""
    result = train(model.MIN_OCC_HALF, 2, 35.0)
    assert result["repeated"] == 0 and result["missed"] == 0 and result["locks"] == 0
    cfg = model.Config(occ_half=model.MIN_OCC_HALF, pilot_pairs=2, pilot_bin=[-32, 31] + [0] * 14)
    assert model.validate(cfg, model.LARGE) == 0
