"""Replay checks for the top-level testbench."""

import itertools

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamFrame

from hm_env import Scoreboard
from hm_regs import read as read_register
from hm_model import channel

REPLAY_PORTS = ("offer_valid_o", "req_valid_i", "req_ready_o", "abort_valid_o", "replay_pending_o", "store_free_o")

# REPLAY_STATUS fields, and the clocks by which a poll of it can trail the port it shows
REPLAY_STATUS_ADDRESS = 0x018
STORE_FREE_MASK = 0x7FFF
PENDING_BIT = 16
POLL_CLOCKS = 16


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


def has_control_registers(top):
    """True when hm_ctrl has the rotation-check input that comes with REPLAY_STATUS and the last-closed-burst registers."""
    try:
        return hasattr(top.u_ctrl, "rotation_fail_valid_i")
    except AttributeError:
        return False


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
    """Clock numbers of replay takes, cuts, aborts and the fall of the pending replay, and the least free store.

    With `tb` given, the free store and the pending flag come from polls of
    REPLAY_STATUS, so a fall is seen up to `resolution` clocks late.
    Otherwise they are read at hm_replay's ports in every clock.
    """

    def __init__(self, dut, replay, tb=None):
        self.dut = dut
        self.replay = replay
        self.tb = tb
        self.resolution = POLL_CLOCKS if tb is not None else 0
        self.clock = 0
        self.takes = []
        self.cuts = []
        self.aborts = []
        self.pending_falls = []
        self.least_free = None
        self.pending = 0
        self.paused = False
        self.polling = False
        self.has_cut = hasattr(replay, "cut_valid_i")

    def note_status(self, free, pending):
        self.least_free = free if self.least_free is None else min(self.least_free, free)
        if self.pending and not pending:
            self.pending_falls.append(self.clock)
        self.pending = pending

    async def poll(self):
        while True:
            if self.paused:
                await RisingEdge(self.dut.clk)
                continue
            self.polling = True
            value = await read_register(self.tb, REPLAY_STATUS_ADDRESS)
            self.polling = False
            self.note_status(value & STORE_FREE_MASK, value >> PENDING_BIT & 1)

    async def pause(self):
        """Stop polling before a reset, because an access while the APB side is in reset never completes."""
        self.paused = True
        while self.polling:
            await RisingEdge(self.dut.clk)

    def resume(self):
        self.paused = False

    async def status(self):
        """Free store and pending flag now, from REPLAY_STATUS or from the ports."""
        if self.tb is None:
            return int(self.replay.store_free_o.value), int(self.replay.replay_pending_o.value)
        value = await read_register(self.tb, REPLAY_STATUS_ADDRESS)
        return value & STORE_FREE_MASK, value >> PENDING_BIT & 1

    async def run(self):
        replay = self.replay
        if self.tb is not None:
            cocotb.start_soon(self.poll())
        while True:
            await RisingEdge(self.dut.clk)
            self.clock += 1
            if int(replay.req_valid_i.value) and int(replay.req_ready_o.value):
                self.takes.append(self.clock)
            if self.has_cut and int(replay.cut_valid_i.value):
                self.cuts.append(self.clock)
            if int(replay.abort_valid_o.value):
                self.aborts.append(self.clock)
            if self.tb is None:
                self.note_status(int(replay.store_free_o.value), int(replay.replay_pending_o.value))
