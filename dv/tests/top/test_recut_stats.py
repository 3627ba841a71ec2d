"""Statistics after a second cut, preemption after a replay abort and replayed CES frames of a cut burst, on hm_top."""

import numpy as np
import pytest

from hm_model import airif, channel, receiver, stimulus
from hm_runner import BUILD, run_cocotb
from test_top import top_sources

# The narrowest legal band (NARROW_BAND rule) makes records of at least 33 beats, so the abort record of
# replay_abort_in_readout no longer fits the 58 beats downstream of the readout behind two replayed records
# and the case is not reached. It stays in the suite as a known issue.
UNREACHED = pytest.mark.xfail(reason="case not reached with the narrowest legal band", strict=True)

CASES = [
    "recut_records_waiting",
    "recut_after_abort_left",
    "recut_abort_in_readout",
    "preempt_after_replay_abort",
    pytest.param("replay_abort_in_readout", marks=UNREACHED),
    "replayed_ces1_after_cut",
]


@pytest.mark.parametrize("testcase", CASES)
def test_recut_stats(testcase):
    run_cocotb(
        area="top/large",
        toplevel="hm_tb_top",
        sources=top_sources(0),
        test_module="recut_stats_tests",
        parameters={"Build": 0},
        testcase=testcase,
        extra_env={"HM_BUILD": "0"},
        test_dir=BUILD / "top" / f"run_recut_stats_{testcase}",
    )


def spliced_stream(cfg, symbol, before, seed):
    """A burst, and a second one starting `before` vectors before the end of the first one's data symbol `symbol`."""
    rng = np.random.default_rng(seed)
    n_fft = airif.fft_size(cfg)
    scenario = channel.Scenario(epsilon=1.7, snr_db=35.0)
    old = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=2 * n_fft + 200, tail=0)
    new = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=0, tail=400)
    old_start = old.bursts[0].start
    junction = receiver.symbol_end(old_start, cfg, symbol) - before + 1
    re = [np.concatenate([a[:junction], b]) for a, b in zip(old.re, new.re)]
    im = [np.concatenate([a[:junction], b]) for a, b in zip(old.im, new.im)]
    return re, im, old_start, junction


def stored_config(symbols):
    return airif.make_config(fft_log2=7, cp_len=8, occ_half=52, pilot_bin=[-50, -18, 16, 48], num_symbols=symbols,
                             modulation=airif.QAM16, ant_mask=0x1, block_mode=1, det_plateau=8, sample_period=4)


def old_records(run):
    return [(r.header["symbol"], r.header["abort"]) for r in run.records if r.header["burst_id"] == 0]


@pytest.mark.parametrize("abort,kept,cause", [(2, 1, receiver.CAUSE_PREEMPTION), (1, 1, receiver.CAUSE_REPLAY_TIMEOUT)])
def test_model_preemption_after_replay_abort(abort, kept, cause):
    """A lock after a replay abort cuts the stored burst again only when it keeps fewer symbols than the abort."""
    cfg = stored_config(3)
    re, im, old_start, junction = spliced_stream(cfg, 1, 30, 41)
    options = receiver.Options(num_antennas=4, replay_aborts={0: abort})
    run = receiver.Receiver(options).run_stream(re, im, cfg)
    old, new = [t for t in run.bursts if t.admitted]
    print(f"abort keeps {abort}: model keeps {old.kept} with cause {old.cause}, last replayed frame {old.replay_last}, "
          f"records {old_records(run)}")
    assert old.stored and new.done_vector > receiver.symbol_end(old_start, cfg, 2)
    assert (old.kept, old.cause, old.replay_last) == (kept, cause, 4)
    assert old_records(run) == [(d, 0) for d in range(kept)] + [(kept - 1, 1)]


@pytest.mark.parametrize("after_lock", [False, True])
def test_model_lock_after_final_record(after_lock):
    """A lock after the earlier cut's abort record has entered the readout leaves the burst's records alone."""
    cfg = airif.make_config(fft_log2=7, cp_len=8, occ_half=52, pilot_bin=[-50, -18, 16, 48], num_symbols=20,
                            modulation=airif.QAM16, ant_mask=0x3, det_plateau=8, sample_period=4)
    re, im, old_start, junction = spliced_stream(cfg, 10, 72, 42)
    stop = receiver.symbol_end(old_start, cfg, 11) + 1
    final = junction + (4 * airif.fft_size(cfg) if after_lock else 200)
    options = receiver.Options(num_antennas=4, cuts={0: (12, receiver.CAUSE_TIMEOUT, stop - 1)}, final_vectors={0: final})
    run = receiver.Receiver(options).run_stream(re, im, cfg)
    old, new = [t for t in run.bursts if t.admitted]
    print(f"final record at vector {final}, lock at {new.done_vector}: model keeps {old.kept} with cause {old.cause}")
    assert (final > new.done_vector) == after_lock
    want = (10, receiver.CAUSE_PREEMPTION) if after_lock else (12, receiver.CAUSE_TIMEOUT)
    assert (old.kept, old.cause) == want
    assert old_records(run) == [(d, 0) for d in range(want[0])] + [(want[0] - 1, 1)]
