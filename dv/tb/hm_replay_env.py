"""Replay checks for the top-level testbench."""

import itertools

from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from hm_env import Scoreboard
from hm_model import channel

REPLAY_PORTS = ("offer_valid_o", "req_valid_i", "req_ready_o", "abort_valid_o", "replay_pending_o", "store_free_o")


class PartialScoreboard(Scoreboard):
    """Scoreboard that compares only the bursts the model was run for.

    A test that changes the antenna mask mid-stream runs the model over the
    part before the change, and checks the later bursts by hard decisions.
    """

    def __init__(self, log, modelled, skip_aborts=False):
        super().__init__(log)
        self.modelled = set(modelled)
        self.skip_aborts = skip_aborts

    def check_model(self, record):
        # Leave abort records to the test when the model cannot place the cut
        if record.header["burst_id"] not in self.modelled or (self.skip_aborts and record.header["abort"]):
            return False
        return super().check_model(record)

    def set_model(self, run, stream=None):
        super().set_model(run, stream)
        self.model = {key: record for key, record in self.model.items() if key[0] in self.modelled}


def send_unmodelled(tb, re, im):
    """Queue ADC codes without running the model over them."""
    tb.stream.exact = False
    for a in range(tb.num_antennas):
        words = [channel.pack_sample(r, i) for r, i in zip(re[a], im[a])]
        tb.sources[a].send_nowait(AxiStreamFrame(words))


def hold_output(tb):
    """Hold m_llr_tready low until the pause generator is replaced."""
    tb.sink.set_pause_generator(itertools.repeat(True))


def find_replay(top):
    """Handle of the hm_replay instance inside hm_top, found by its ports; None when hm_top has none."""
    for child in top:
        try:
            if all(hasattr(child, name) for name in REPLAY_PORTS):
                return child
        except (AttributeError, TypeError):
            continue
    return None


class ReplayProbe:
    """Clock numbers of replay takes, cuts, aborts and the fall of replay_pending_o, and the least free store."""

    def __init__(self, dut, replay):
        self.dut = dut
        self.replay = replay
        self.clock = 0
        self.takes = []
        self.cuts = []
        self.aborts = []
        self.pending_falls = []
        self.least_free = None
        self.has_cut = hasattr(replay, "cut_valid_i")

    async def run(self):
        replay = self.replay
        pending = 0
        while True:
            await RisingEdge(self.dut.clk)
            self.clock += 1
            if int(replay.req_valid_i.value) and int(replay.req_ready_o.value):
                self.takes.append(self.clock)
            if self.has_cut and int(replay.cut_valid_i.value):
                self.cuts.append(self.clock)
            if int(replay.abort_valid_o.value):
                self.aborts.append(self.clock)
            free = int(replay.store_free_o.value)
            self.least_free = free if self.least_free is None else min(self.least_free, free)
            now = int(replay.replay_pending_o.value)
            if pending and not now:
                self.pending_falls.append(self.clock)
            pending = now
