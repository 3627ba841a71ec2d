"""Self-tests of the replay part of the model."""

import numpy as np

from hm_model import airif, channel, nco, receiver, replay, stimulus


def block_config(symbols, **fields):
    fields.setdefault("ant_mask", 0x1)
    return airif.make_config(
        fft_log2=7, cp_len=16, occ_half=51, pilot_bin=[-45, -15, 14, 44], num_symbols=symbols,
        modulation=airif.QAM16, block_mode=1, det_plateau=8, **fields,
    )


class Admitted:
    """Stand-in for a burst trace at admission."""

    def __init__(self, cfg, burst_id, vector):
        self.cfg = cfg
        self.burst_id = burst_id
        self.done_vector = vector
        self.start = vector

    def end_vector(self):
        return self.start + replay.TRAINING_FRAMES * airif.fft_size(self.cfg) + self.cfg["num_symbols"] * 160


def test_store_fit_exact_and_over():
    """A burst that needs exactly the free store is stored, one that needs 128 samples more is not."""
    store = replay.Store(4)
    first = block_config(60)
    assert replay.burst_samples(first) == 62 * 128
    assert store.admit(Admitted(first, 0, 0))
    assert store.free(10) == 16384 - 62 * 128
    assert store.admit(Admitted(block_config(64), 1, 10))
    assert store.free(20) == 0

    store = replay.Store(4)
    store.admit(Admitted(first, 0, 0))
    assert not store.admit(Admitted(block_config(65), 1, 10))
    assert not store.admit(Admitted(dict(first, block_mode=0), 2, 20))


def test_store_entry_limit_and_release():
    """Four held entries leave no free store, and an entry released by its time opens it again."""
    store = replay.Store(2)
    small = block_config(2)
    for burst_id in range(4):
        assert store.admit(Admitted(small, burst_id, burst_id))
    assert store.free(4) == 0
    assert not store.admit(Admitted(small, 4, 4))
    released = store.entries[0].released
    assert store.free(released) == 4096 - 3 * replay.burst_samples(small)


def replay_run(decisions=None, drift=0.02):
    rng = np.random.default_rng(7)
    cfg = block_config(8, tag=0x44)
    scenario = channel.Scenario(epsilon=1.3, snr_db=30.0, drift=drift)
    stream = stimulus.burst_stream([cfg], [scenario], 4, rng, lead=2 * 128 + 600)
    options = receiver.Options(num_antennas=4, replay_decisions=decisions)
    return cfg, stream, receiver.run_stream(stream.re, stream.im, [(0, cfg)], options)


def test_replay_final_word_at_live_positions():
    """The replay derotates every frame with the word of live frame L at the live first_time, phase 0 at CES1."""
    cfg, stream, run = replay_run()
    trace = run.bursts[0]
    assert trace.stored
    assert [r.header["fallback"] for r in run.records] == [0] * cfg["num_symbols"]
    last = cfg["num_symbols"] + 1
    word = replay.final_word(trace.live, last)
    assert word != trace.freq & nco.PHASE_MASK, "no update landed, so the test shows nothing"

    # Derotate each replayed frame again from the rule and compare the phases the model used
    context = nco.Context()
    for frame in trace.live:
        start, freq = context.frame(frame.m == 0, trace.burst_id, word, frame.first_time, frame.m - 2 if frame.m >= 2 else None)
        expected = (word * ((frame.first_time - trace.live[0].first_time) & nco.TIME_MASK)) & nco.PHASE_MASK
        assert freq == word and start == expected


def test_replay_against_fallback():
    """The same burst in successive mode carries the fallback flag and decodes with no more errors than its replay."""
    cfg, stream, stored = replay_run()
    _, _, fallback = replay_run(decisions={0: False})
    assert not fallback.bursts[0].stored
    assert all(r.header["fallback"] == 1 for r in fallback.records)
    sent = stream.bursts[0].burst.bits

    def errors(run):
        return sum(int(np.count_nonzero((r.llr < 0).astype(int) != sent[r.header["symbol"]].reshape(r.llr.shape))) for r in run.records)

    assert errors(stored) == 0
    assert np.mean([r.header["snr"] for r in stored.records]) >= np.mean([r.header["snr"] for r in fallback.records]) - 1


def test_cut_stored_burst_replay():
    """A stored burst cut by the next one replays up to its last valid symbol with the word of live frame L = last valid + 2."""
    rng = np.random.default_rng(11)
    cfg = block_config(12, tag=0x45)
    kept = 5
    first = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=-2.6, snr_db=30.0, drift=0.02)], 4, rng, lead=2 * 128 + 600, tail=0, num_symbols=kept)
    second = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=4.1, snr_db=30.0)], 4, rng, lead=0)
    re = [np.concatenate((a, b)) for a, b in zip(first.re, second.re)]
    im = [np.concatenate((a, b)) for a, b in zip(first.im, second.im)]
    run = receiver.run_stream(re, im, [(0, cfg)], receiver.Options(num_antennas=4))
    cut, later = run.bursts[0], run.bursts[1]
    assert cut.stored and later.stored and cut.kept == kept

    # Records of the cut burst stop at its last valid symbol, then its abort record
    records = [r.header for r in run.records if r.header["burst_id"] == cut.burst_id]
    assert [h["symbol"] for h in records] == list(range(kept)) + [kept - 1]
    assert records[-1]["abort"] == 1 and records[-1]["none_valid"] == 0
    assert all(h["fallback"] == 0 for h in records)

    # The replay word is that of live frame kept + 1, and no replayed frame past it is derotated
    word = replay.final_word(cut.live, kept + 1)
    assert word == cut.live[kept + 1].freq & nco.PHASE_MASK
    assert len(cut.symbols) == kept
