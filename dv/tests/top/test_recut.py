"""Preemption after an earlier cut and burst activity after window shifts, model and hm_top on Verilator."""

import numpy as np
import pytest

from hm_model import acq, airif, channel, detect, receiver, replay, stimulus
from hm_reconfig import kept_symbols
from hm_runner import BUILD, run_cocotb
from test_top import top_sources

CASES = [
    "preempt_after_antenna_loss",
    "preempt_after_timeout",
    "late_in_shifted_window",
]


@pytest.mark.parametrize("testcase", CASES)
def test_recut(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="recut_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_recut_{testcase}",
    )


def recut_config(symbols=20):
    return airif.make_config(fft_log2=7, cp_len=8, occ_half=52, pilot_bin=[-50, -18, 16, 48], num_symbols=symbols,
                             modulation=airif.QAM16, ant_mask=0x3, det_plateau=8, sample_period=4)


def overlapped_stream(cfg, rng):
    """Two bursts, the second starting in the middle of the first one's data symbol 10."""
    n_fft = airif.fft_size(cfg)
    scenario = channel.Scenario(epsilon=2.3, snr_db=35.0)
    old = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=2 * n_fft + 200, tail=0)
    new = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=0, tail=400)
    old_start = old.bursts[0].start
    junction = old_start + 2 * n_fft + 12 * (n_fft + cfg["cp_len"]) + (n_fft + cfg["cp_len"]) // 2
    re = [np.concatenate([a[:junction], b]) for a, b in zip(old.re, new.re)]
    im = [np.concatenate([a[:junction], b]) for a, b in zip(old.im, new.im)]
    return re, im, old_start, junction


@pytest.mark.parametrize("earlier,cause,recut", [(12, receiver.CAUSE_ANTENNAS, True), (8, receiver.CAUSE_TIMEOUT, False)])
def test_model_preemption_after_earlier_cut(earlier, cause, recut):
    """The lock cuts a burst again when it keeps fewer symbols than an earlier cut, and leaves a smaller cut alone."""
    cfg = recut_config()
    re, im, old_start, junction = overlapped_stream(cfg, np.random.default_rng(31))
    last_active = old_start + 2 * airif.fft_size(cfg) + (earlier + 2) * (airif.fft_size(cfg) + cfg["cp_len"]) - 1
    options = receiver.Options(num_antennas=4, cuts={0: (earlier, cause, last_active)})
    run = receiver.Receiver(options).run_stream(re, im, cfg)
    old, new = [t for t in run.bursts if t.admitted]
    keep = kept_symbols(old_start, cfg, junction)
    records = [(r.header["symbol"], r.header["abort"]) for r in run.records if r.header["burst_id"] == 0]
    print(f"earlier cut keeps {earlier} (cause {cause}), preemption rule keeps {keep}: model keeps {old.kept} with cause "
          f"{old.cause}, records {records}")
    assert (old.start, new.start) == (old_start, junction)
    want = keep if recut else earlier
    assert (old.kept, old.cause) == (want, receiver.CAUSE_PREEMPTION if recut else cause)
    assert records == [(d, 0) for d in range(want)] + [(want - 1, 1)]


def candidate_of(start, cfg, metric):
    """The detector candidate of a burst at `start` with peak metric `metric`, its peak at the apex."""
    n_fft = airif.fft_size(cfg)
    apex = start + 2 * n_fft - 1
    return detect.Candidate(apex + detect.hold_vectors(n_fft), start, metric, apex)


def test_model_cut_search_with_shifts():
    """The cut search compares each symbol end moved by the shifts that have landed by the lock.

    The new burst starts in the record's data symbols with exactly half of the record's detector
    metric, the least that the lock guard admits, so it preempts the record.
    """
    cfg = recut_config()
    start = 1000
    n_fft = airif.fft_size(cfg)
    lock = acq.Result(True, start, 0, 40000)
    old = receiver.BurstTrace(candidate=candidate_of(start, cfg, 60000), cfg=cfg, acq=lock, start=start, burst_id=0)
    for m in range(12):
        shift = 3 if m >= 8 else 0
        first = receiver.frame_first(start, cfg, m) + shift
        old.live.append(replay.LiveFrame(m, first, 0, shift))

    # Start the new burst two vectors after the nominal end of data symbol 9, which the moved window still reads
    s_new = receiver.symbol_end(start, cfg, 9) + 2
    new = receiver.BurstTrace(candidate=candidate_of(s_new, cfg, 30000), cfg=cfg, acq=lock, start=s_new, burst_id=0,
                              done_vector=s_new + 3 * n_fft)
    sigma = receiver.landed_shift(old, new.done_vector)
    receiver.Receiver()._preempt([old, new])
    print(f"shift sum {sigma} at the lock, old burst keeps {old.kept} with cause {old.cause}, new burst id {new.burst_id}")
    assert sigma == 3
    assert (old.kept, old.cause, new.burst_id, new.refused) == (9, receiver.CAUSE_PREEMPTION, 1, False)

    # Check that a lock one below half of the record's metric is refused and leaves the record whole
    weaker = receiver.BurstTrace(candidate=candidate_of(s_new, cfg, 29999), cfg=cfg, acq=lock, start=s_new, burst_id=0,
                                 done_vector=s_new + 3 * n_fft)
    record = receiver.BurstTrace(candidate=old.candidate, cfg=cfg, acq=lock, start=start, burst_id=0, live=old.live)
    receiver.Receiver()._preempt([record, weaker])
    print(f"detector metric 29999 of 60000: refused {weaker.refused}, record keeps {record.kept}")
    assert (record.kept, weaker.refused, weaker.burst_id) == (None, True, None)


def test_model_activity_end_moves():
    """Burst activity ends at the last useful vector moved by the burst's final shift sum."""
    cfg = recut_config()
    trace = receiver.BurstTrace(candidate=candidate_of(500, cfg, 60000), cfg=cfg, start=500, burst_id=0, sigma=-2)
    assert trace.end_vector() == receiver.symbol_end(500, cfg, cfg["num_symbols"] - 1) - 2
