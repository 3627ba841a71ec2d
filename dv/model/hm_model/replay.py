"""Replay store, fit and replay order."""

from dataclasses import dataclass

from . import airif, nco

# Store depth in complex samples, by number of build antennas
STORE_DEPTH = {4: 16384, 2: 4096}
STORE_ENTRIES = 4

# Frames of a burst ahead of its data symbols (CES1, CES2)
TRAINING_FRAMES = 2


def burst_samples(cfg):
    """Store space of one burst, (2 + S) N n_act."""
    return (TRAINING_FRAMES + cfg["num_symbols"]) * airif.fft_size(cfg) * len(airif.antennas(cfg))


def fits(cfg, free):
    return bool(cfg["block_mode"]) and burst_samples(cfg) <= free


@dataclass
class Entry:
    burst_id: int
    samples: int
    released: int


class Store:
    """Admission fit of block-mode bursts against the free store.

    The release time of a held entry depends on the free FFT slots the
    scheduler finds, which the model does not follow. By default an entry
    counts as held until its live pass has ended and a replay at one frame per
    symbol period could have finished. A test that runs bursts close enough
    for this to matter passes `decisions`, one flag per admitted burst id,
    read from the records the design produced.
    """

    def __init__(self, num_antennas, decisions=None):
        self.depth = STORE_DEPTH[num_antennas]
        self.decisions = decisions
        self.entries = []

    def free(self, vector):
        self.entries = [e for e in self.entries if e.released > vector]
        if len(self.entries) >= STORE_ENTRIES:
            return 0
        return self.depth - sum(e.samples for e in self.entries)

    def admit(self, trace):
        """True when the burst of `trace` is stored for replay, False when it runs in successive mode."""
        cfg = trace.cfg
        if not cfg["block_mode"]:
            return False
        admitted = trace.done_vector
        if self.decisions is not None and trace.burst_id in self.decisions:
            stored = bool(self.decisions[trace.burst_id])
        else:
            stored = fits(cfg, self.free(admitted))
        if stored:
            span = (TRAINING_FRAMES + cfg["num_symbols"]) * (airif.fft_size(cfg) + cfg["cp_len"])
            self.entries.append(Entry(trace.burst_id, burst_samples(cfg), trace.end_vector() + span))
        return stored


@dataclass
class LiveFrame:
    """What hm_replay keeps of live frame m: first_time, and the word it left hm_nco with."""

    m: int
    first_time: int
    freq: int
    shift: int


def final_word(frames, last):
    """desc.freq of live frame `last` (L), the word the replay derotates with."""
    return frames[last].freq & nco.PHASE_MASK
