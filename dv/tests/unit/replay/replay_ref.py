"""Transaction model of the replay store, written from the Replay section."""

from replay_structs import KIND_CES1, KIND_CES2, KIND_DATA

ENTRIES = 4
MIN_FRAME = 128
WINDOW_ADVANCE = 4

BUILDS = {
    "large": {"depth": 16384, "antennas": 4, "fft_max_log2": 11},
    "small": {"depth": 4096, "antennas": 2, "fft_max_log2": 9},
}


def ones(mask):
    return bin(mask).count("1")


def frame_index(desc):
    if desc["kind"] == KIND_CES1:
        return 0
    if desc["kind"] == KIND_CES2:
        return 1
    return desc["symbol"] + 2


def replay_need(cfg, antennas):
    """Store samples that a block-mode burst of this configuration needs."""
    mask = cfg["ant_mask"] & ((1 << antennas) - 1)
    return (2 + cfg["num_symbols"]) * (1 << cfg["fft_log2"]) * ones(mask)


def fits(cfg, antennas, store_free):
    """The admission fit rule: (2 + S) N n_act at most the free store."""
    return replay_need(cfg, antennas) <= store_free


class Entry:
    def __init__(self, burst_id, slot, cfg, antennas, base, table_base):
        self.burst_id = burst_id
        self.slot = slot
        self.cfg = cfg
        self.log2 = cfg["fft_log2"]
        self.ant_frame = cfg["ant_mask"] & ((1 << antennas) - 1)
        self.n_cfg = ones(self.ant_frame)
        self.frames = cfg["num_symbols"] + 2
        self.final = cfg["num_symbols"] + 1
        self.size = self.frames * (1 << self.log2) * self.n_cfg
        self.base = base
        self.table_base = table_base
        self.limit = self.final
        self.state = "writing"
        self.written = set()
        self.recorded = set()
        self.times = {}
        self.uses = {}
        self.freqs = {}
        self.next_frame = 0

    def frame_address(self, m):
        return self.base + m * (1 << self.log2) * self.n_cfg


class ReplayRef:
    """Store, entries and offers. Timing is checked by the bench."""

    def __init__(self, build):
        self.depth = BUILDS[build]["depth"]
        self.antennas = BUILDS[build]["antennas"]
        self.reset()

    def reset(self):
        self.store = [None] * self.depth
        self.entries = []
        self.next_base = 0
        self.next_table = 0

    # Allocation
    def held_size(self):
        return sum(entry.size for entry in self.entries)

    def store_free(self):
        if len(self.entries) == ENTRIES:
            return 0
        return self.depth - self.held_size()

    def admit(self, burst_id, slot, cfg, emit):
        if emit:
            return None
        entry = Entry(burst_id, slot, cfg, self.antennas, self.next_base, self.next_table)
        assert entry.size <= self.store_free(), "admitted a burst that does not fit"
        self.entries.append(entry)
        self.next_base = (self.next_base + entry.size) % self.depth
        self.next_table = (self.next_table + entry.frames) % (self.depth // MIN_FRAME)
        return entry

    def find(self, burst_id, states=("writing",)):
        for entry in self.entries:
            if entry.burst_id == burst_id and entry.state in states:
                return entry
        return None

    # Live pass
    def live_frame(self, desc, beats):
        """A whole live frame from the input ring, decided at its first beat."""
        if desc["replay"] or desc["kind"] not in (KIND_CES1, KIND_CES2, KIND_DATA):
            return None
        entry = self.find(desc["burst_id"])
        if entry is None:
            return None
        m = frame_index(desc)
        address = entry.frame_address(m)
        for k, beat in enumerate(beats):
            self.store[(address + k) % self.depth] = (beat["antenna"], beat["re"], beat["im"])
        return entry

    def live_last(self, desc, entry):
        """The last beat of a live frame has been written."""
        if entry is not None and entry.state == "writing":
            entry.written.add(frame_index(desc))
            self.update_ready(entry)

    def final_desc(self, desc):
        """hm_fft's final descriptor: time, combining set and frequency word of a live frame."""
        if desc["replay"] or desc["kind"] not in (KIND_CES1, KIND_CES2, KIND_DATA):
            return
        entry = self.find(desc["burst_id"])
        if entry is None:
            return
        m = frame_index(desc)
        entry.times[m] = desc["first_time"]
        entry.uses[m] = desc["ant_use"]
        entry.freqs[m] = desc["freq"]
        entry.recorded.add(m)
        self.update_ready(entry)

    def update_ready(self, entry):
        if entry.state != "writing":
            return
        if entry.limit in entry.written and entry.limit in entry.recorded:
            entry.state = "ready"

    def cut(self, burst_id, last_valid, none_valid, replay=0):
        if replay:
            return
        entry = self.find(burst_id, ("writing", "ready"))
        if entry is None:
            return
        if none_valid:
            entry.state = "dropped"
        else:
            entry.limit = min(entry.limit, last_valid + 2)
            self.update_ready(entry)

    # Replay
    def head(self):
        return self.entries[0] if self.entries else None

    def offer(self):
        """The request the head entry offers next, or None."""
        entry = self.head()
        if entry is None or entry.state != "ready" or entry.next_frame > entry.limit:
            return None
        m = entry.next_frame
        cp = entry.cfg["cp_len"]
        kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
        desc = dict(replay=1, burst_id=entry.burst_id, slot=entry.slot, kind=kind,
                    symbol=m - 2 if m >= 2 else 0, last_symbol=int(m == entry.final), emit=1,
                    aborted=0, fallback=0, ant_frame=entry.ant_frame, ant_use=entry.uses[m], exponent=0,
                    first_time=entry.times[m], freq=entry.freqs[entry.limit])
        return dict(replay=1, first_sample=entry.times[m],
                    prefix_skipped=cp - WINDOW_ADVANCE if m == 0 else cp,
                    fft_log2=entry.log2, ant_mask=entry.ant_frame, desc=desc)

    def take(self):
        """Take the head's offer. Return the offer and the beats it reads."""
        request = self.offer()
        assert request is not None, "took a request with no offer"
        entry = self.head()
        m = entry.next_frame
        address = entry.frame_address(m)
        count = (1 << entry.log2) * entry.n_cfg
        beats = []
        for k in range(count):
            word = self.store[(address + k) % self.depth]
            assert word is not None, f"replay reads an unwritten sample at frame {m}, beat {k}"
            beats.append(dict(first=int(k == 0), last=int(k == count - 1), antenna=word[0],
                              re=word[1], im=word[2]))
        entry.next_frame += 1
        return request, beats

    def head_finished(self):
        """The head has nothing more to offer and can be released."""
        entry = self.head()
        if entry is None:
            return False
        if entry.state == "dropped":
            return True
        return entry.state == "ready" and entry.next_frame > entry.limit

    def release(self):
        self.entries.pop(0)

    def abort(self):
        """Abort the head's replay after its timeout. Return the abort fields."""
        entry = self.head()
        taken_data = max(entry.next_frame - 2, 0)
        fields = dict(burst_id=entry.burst_id, slot=entry.slot,
                      none_valid=int(taken_data == 0),
                      last_valid=taken_data - 1 if taken_data else 0,
                      dropped=entry.limit - 1 - taken_data)
        self.release()
        return fields

    def pending(self):
        return any(entry.state in ("writing", "ready") for entry in self.entries)
