"""Unit-boundary monitors inside hm_top."""

import logging
from collections import deque

import numpy as np
from cocotb.triggers import RisingEdge

from hm_common_model import cmult
from hm_model import nco

# Packed struct fields of hm_pkg, most significant first, as (name, width, signed)
DESC_FIELDS = (
    ("replay", 1, False),
    ("burst_id", 8, False),
    ("slot", 2, False),
    ("kind", 2, False),
    ("symbol", 10, False),
    ("last_symbol", 1, False),
    ("emit", 1, False),
    ("aborted", 1, False),
    ("fallback", 1, False),
    ("ant_frame", 4, False),
    ("ant_use", 4, False),
    ("exponent", 16, False),
    ("first_time", 24, False),
    ("freq", 32, True),
)
FRAME_BEAT_FIELDS = (("first", 1, False), ("last", 1, False), ("antenna", 2, False), ("re", 12, True), ("im", 12, True))
ROT_BEAT_FIELDS = (("first", 1, False), ("last", 1, False), ("antenna", 2, False), ("re", 14, True), ("im", 14, True))
UPDATE_FIELDS = (("replay", 1, False), ("burst_id", 8, False), ("symbol", 10, False), ("delta", 32, True))
SHIFT_FIELDS = (("replay", 1, False), ("burst_id", 8, False), ("symbol", 10, False), ("later", 1, False))
CORR_FIELDS = (
    ("replay", 1, False),
    ("burst_id", 8, False),
    ("symbol", 10, False),
    ("cpe_cos", 16, True),
    ("cpe_sin", 16, True),
    ("slope", 16, True),
    ("snr", 8, False),
)
REC_FIELDS = (
    ("header", 1, False),
    ("last", 1, False),
    ("burst_id", 8, False),
    ("symbol", 10, False),
    ("tag", 8, False),
    ("snr", 8, False),
    ("first_flag", 1, False),
    ("last_flag", 1, False),
    ("aborted", 1, False),
    ("fallback", 1, False),
    ("ant_drop", 1, False),
    ("modulation", 3, False),
    ("re", 16, True),
    ("im", 16, True),
    ("reliability", 16, False),
)

KIND_CES1, KIND_CES2, KIND_DATA, KIND_CLOSE = range(4)


def unpack(word, fields):
    """Split a packed struct value into a dict of its fields."""
    out = {}
    shift = sum(width for _, width, _ in fields)
    for name, width, signed in fields:
        shift -= width
        value = (word >> shift) & ((1 << width) - 1)
        if signed and value >> (width - 1):
            value -= 1 << width
        out[name] = value
    return out


def struct_width(fields):
    return sum(width for _, width, _ in fields)


def read_struct(handle, fields):
    return unpack(int(handle.value), fields)


def check_width(handle, fields, name):
    width = len(handle)
    if width != struct_width(fields):
        raise AssertionError(f"{name} is {width} bits wide, the monitor expects {struct_width(fields)}")


class PhaseContext:
    """One derotator context under the landing rule of frequency updates."""

    def __init__(self):
        self.loaded = False
        self.burst_id = None
        self.freq = 0
        self.phase = 0
        self.time = 0
        self.pending = []

    def update(self, upd):
        if self.loaded and upd["burst_id"] == self.burst_id:
            self.pending.append((upd["symbol"], upd["delta"]))
            return True
        return False

    def start(self, desc):
        """Start phase and word of a frame; also the pending orders that its symbol overtakes."""
        overtaken = []
        if desc["kind"] == KIND_CES1 or not self.loaded or desc["burst_id"] != self.burst_id:
            self.loaded = True
            self.burst_id = desc["burst_id"]
            self.freq = desc["freq"] & nco.PHASE_MASK
            self.pending = []
            start = 0
        else:
            start = (self.phase + self.freq * ((desc["first_time"] - self.time) & nco.TIME_MASK)) & nco.PHASE_MASK
            if desc["kind"] == KIND_DATA:
                landing = [delta for symbol, delta in self.pending if symbol == desc["symbol"]]
                overtaken = [symbol for symbol, _ in self.pending if symbol < desc["symbol"]]
                self.pending = [(s, d) for s, d in self.pending if s > desc["symbol"]]
                self.freq = (self.freq + sum(landing)) & nco.PHASE_MASK
        self.phase = start
        self.time = desc["first_time"] & nco.TIME_MASK
        return start, self.freq, overtaken


class DerotatorMonitor:
    """Check the frame phase and word of hm_nco against its input beats and the update stream.

    The first vectors and the last vector of every frame are derotated here
    from the input beats with the phase that continuity demands and compared
    with hm_nco's output bit for bit, and every output descriptor must carry
    the word that the updates received so far give.
    """

    EDGE_VECTORS = 4

    def __init__(self, dut, log=None):
        top = dut.u_top
        self.dut = dut
        self.log = log or logging.getLogger("cocotb.tb.nco")
        self.beat_valid, self.beat = top.beat_valid, top.beat
        self.in_desc_valid, self.in_desc = top.beat_desc_valid, top.beat_desc
        self.rot_valid, self.rot = top.rot_valid, top.rot
        self.out_desc_valid, self.out_desc = top.rot_desc_valid, top.rot_desc
        self.upd_valid, self.upd = top.upd_valid, top.upd
        check_width(self.in_desc, DESC_FIELDS, "beat_desc")
        check_width(self.out_desc, DESC_FIELDS, "rot_desc")
        check_width(self.beat, FRAME_BEAT_FIELDS, "beat")
        check_width(self.rot, ROT_BEAT_FIELDS, "rot")
        check_width(self.upd, UPDATE_FIELDS, "upd")
        self.contexts = [PhaseContext(), PhaseContext()]
        self.frames = []
        self.errors = []
        self.frames_checked = 0
        self.updates = []
        self.ignored_updates = 0
        self.words = {}

    def error(self, text):
        if len(self.errors) < 20:
            self.log.error(text)
        self.errors.append(text)

    def open_frame(self, desc):
        start, freq, overtaken = self.contexts[desc["replay"]].start(desc)
        if overtaken:
            self.error(f"burst {desc['burst_id']} data frame {desc['symbol']} overtakes pending updates for symbols {overtaken}")
        return Frame(desc, start, freq)

    def check_frame(self, frame):
        desc, out_desc = frame.desc, frame.out_desc
        where = f"burst {desc['burst_id']} replay {desc['replay']} kind {desc['kind']} symbol {desc['symbol']}"
        if (out_desc["freq"] & nco.PHASE_MASK) != frame.freq:
            self.error(f"{where}: descriptor word {out_desc['freq']}, expected {nco.signed_word(frame.freq)}")
        for name in ("replay", "burst_id", "kind", "symbol", "first_time"):
            if out_desc[name] != desc[name]:
                self.error(f"{where}: output descriptor {name} {out_desc[name]}, input {desc[name]}")
        inputs = frame.head_in + list(frame.tail_in)
        outputs = frame.head_out + list(frame.tail_out)
        if len(inputs) != len(outputs):
            self.error(f"{where}: {len(frame.head_out)} + {len(frame.tail_out)} edge beats out, {len(frame.head_in)} + {len(frame.tail_in)} in")
            return
        vectors = np.array([v for v, _ in inputs], dtype=np.int64)
        x_re = np.array([b["re"] for _, b in inputs], dtype=np.int64)
        x_im = np.array([b["im"] for _, b in inputs], dtype=np.int64)
        cos, sin = nco.cos_sin((frame.start + vectors * frame.freq) & nco.PHASE_MASK)
        want_re, want_im = cmult(x_re, x_im, cos, sin, nco.ROT_WIDTH, 12, conjugate=True)
        for i, out in enumerate(outputs):
            if (int(want_re[i]), int(want_im[i])) != (out["re"], out["im"]):
                self.error(
                    f"{where}: vector {vectors[i]} antenna {out['antenna']} derotated to ({out['re']}, {out['im']}), "
                    f"the continuous phase gives ({int(want_re[i])}, {int(want_im[i])})"
                )
                break
        self.words[(desc["replay"], desc["burst_id"], desc["kind"], desc["symbol"])] = (nco.signed_word(frame.freq), desc["first_time"])
        self.frames_checked += 1

    async def run(self):
        current_in = None
        current_out = None
        while True:
            await RisingEdge(self.dut.clk)

            # Read the update first, since a load in the same clock goes ahead of it
            upd = read_struct(self.upd, UPDATE_FIELDS) if int(self.upd_valid.value) else None

            # Keep the edge beats of every input frame
            if int(self.beat_valid.value):
                beat = read_struct(self.beat, FRAME_BEAT_FIELDS)
                if int(self.in_desc_valid.value):
                    current_in = self.open_frame(read_struct(self.in_desc, DESC_FIELDS))
                    self.frames.append(current_in)
                if current_in is not None:
                    current_in.take_input(beat, self.EDGE_VECTORS)
            if upd is not None:
                self.updates.append(upd)
                if not self.contexts[upd["replay"]].update(upd):
                    self.ignored_updates += 1

            # Match the output beats to the frames in order
            if int(self.rot_valid.value):
                out = read_struct(self.rot, ROT_BEAT_FIELDS)
                if int(self.out_desc_valid.value):
                    if not self.frames:
                        self.error("derotated frame with no input frame")
                        continue
                    current_out = self.frames.pop(0)
                    current_out.out_desc = read_struct(self.out_desc, DESC_FIELDS)
                if current_out is not None:
                    current_out.take_output(out, self.EDGE_VECTORS)
                    if out["last"]:
                        self.check_frame(current_out)
                        current_out = None

    def summary(self):
        return f"{self.frames_checked} frames checked for phase continuity, {len(self.updates)} updates, {self.ignored_updates} ignored"


class Frame:
    """Edge beats of one frame on both sides of hm_nco."""

    def __init__(self, desc, start, freq):
        self.desc = desc
        self.start = start
        self.freq = freq
        self.out_desc = None
        # Count the frame's lanes, which include a dropped antenna
        self.n_act = max(bin(desc.get("ant_frame", desc["ant_use"])).count("1"), 1)
        self.head_in, self.head_out = [], []
        self.tail_in = deque(maxlen=self.n_act)
        self.tail_out = deque(maxlen=self.n_act)
        self.vector = -1
        self.antenna = None
        self.out_count = 0

    def take_input(self, beat, edge):
        # A vector starts at every beat whose antenna is not above the previous one
        if self.antenna is None or beat["antenna"] <= self.antenna:
            self.vector += 1
        self.antenna = beat["antenna"]
        if self.vector < edge:
            self.head_in.append((self.vector, beat))
        elif beat["last"]:
            self.tail_in.append((self.vector, beat))
            self.tail_in = deque([item for item in self.tail_in if item[0] == self.vector], maxlen=self.n_act)
        else:
            self.tail_in.append((self.vector, beat))

    def take_output(self, out, edge):
        if self.out_count < len(self.head_in):
            self.head_out.append(out)
        else:
            self.tail_out.append(out)
        self.out_count += 1


class StreamTaps:
    """Log every transfer of some unit-boundary streams with its clock number."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.taps = []
        self.seen = {}

    def add(self, name, valid, data, fields, ready=None, keep=None):
        check_width(data, fields, name)
        self.taps.append((name, valid, data, fields, ready, keep))
        self.seen[name] = []

    def watch_ports(self, num_antennas):
        """Also note when every sample vector is complete and when every record's last LLR leaves."""
        dut = self.dut
        self.ports = [(getattr(dut, f"s_ant{a}_tvalid"), getattr(dut, f"s_ant{a}_tready")) for a in range(num_antennas)]
        self.accepted = [0] * num_antennas
        self.vector_clock = []
        self.record_end = {}
        self.header = None

    def _ports(self):
        dut = self.dut
        for a, (valid, ready) in enumerate(self.ports):
            if int(valid.value) and int(ready.value):
                self.accepted[a] += 1
        while len(self.vector_clock) < min(self.accepted):
            self.vector_clock.append(self.clock)
        if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value):
            if int(dut.m_llr_tuser.value):
                word = int(dut.m_llr_tdata.value)
                self.header = (word & 0xFF, (word >> 8) & 0x3FF)
            if int(dut.m_llr_tlast.value) and self.header is not None:
                self.record_end[self.header] = self.clock
                self.header = None

    async def run(self):
        ports = hasattr(self, "ports")
        while True:
            await RisingEdge(self.dut.clk)
            self.clock += 1
            if ports:
                self._ports()
            for name, valid, data, fields, ready, keep in self.taps:
                if int(valid.value) and (ready is None or int(ready.value)):
                    item = read_struct(data, fields)
                    if keep is None or keep(item):
                        self.seen[name].append((self.clock, item))


def track_taps(dut, records=False):
    """Taps on the update, window-shift, correction and optionally record streams."""
    top = dut.u_top
    taps = StreamTaps(dut)
    taps.add("upd", top.upd_valid, top.upd, UPDATE_FIELDS)
    taps.add("corr", top.corr_valid, top.corr, CORR_FIELDS)
    if hasattr(top, "window_shift_valid"):
        taps.add("shift", top.window_shift_valid, top.window_shift, SHIFT_FIELDS)
    if records:
        taps.add("rec", top.rec_valid, top.rec, REC_FIELDS, ready=top.rec_ready)
    return taps


def equalized_points(taps):
    """Equalized data points of every record from hm_eq, keyed by burst id and symbol, in Q3.12 scaled to 1.0."""
    points = {}
    key = None
    values = []
    for _, beat in taps.seen["rec"]:
        if beat["header"]:
            key = (beat["burst_id"], beat["symbol"]) if not beat["aborted"] else None
            values = []
            if beat["last"] and key is not None:
                points[key] = np.zeros(0, dtype=complex)
            continue
        if key is None:
            continue
        values.append(complex(beat["re"], beat["im"]) / 4096.0)
        if beat["last"]:
            points[key] = np.array(values)
            key = None
    return points


def check_update_periods(updates, corrections, burst_id, period, symbols):
    """Errors of the update stream of one burst against one update per period of `period` symbols.

    The period ending at data symbol d sends exactly one update with symbol
    d + 3, also when d + 3 is past the burst, in the clock of the correction
    of d.
    """
    errors = []
    mine = [(clock, u) for clock, u in updates if u["burst_id"] == burst_id and not u["replay"]]
    corr_clock = {c["symbol"]: clock for clock, c in corrections if c["burst_id"] == burst_id and not c["replay"]}
    expected = [d + 3 for d in range(period - 1, symbols, period)]
    got = [u["symbol"] for _, u in mine]
    if got != expected:
        errors.append(f"burst {burst_id}: update symbols {got[:12]}, expected {expected[:12]} for M = {period}")
    for clock, u in mine:
        d = u["symbol"] - 3
        if d in corr_clock and clock != corr_clock[d]:
            errors.append(f"burst {burst_id}: update for symbol {u['symbol']} at clock {clock}, the correction of symbol {d} at {corr_clock[d]}")
    return errors
