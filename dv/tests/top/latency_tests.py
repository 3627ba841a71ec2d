"""Top-level latency of hm_top at full load."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
from hm_env import ExpectedBurst, Testbench, decode_header
from hm_model import airif, channel, stimulus

BUILD = int(os.environ.get("HM_BUILD", "0"))

# Constant terms of the acquisition limit A_max and the latency bound, the pipeline P and the
# join's clocks J, in clocks
ACQ_MARGIN = 233
LATENCY_MARGIN = 600
PIPELINE = 225
JOIN_CLOCKS = 5


class Probe:
    """Clock numbers of the port and unit-boundary events of one run."""

    def __init__(self, dut, num_antennas):
        self.dut = dut
        self.top = dut.u_top
        self.num_antennas = num_antennas
        self.clock = 0
        self.accepted = [0] * num_antennas
        self.vector_clock = []
        self.events = {name: [] for name in ("cand", "acq", "fine", "burst", "request", "rotated", "bins", "bank_ready")}
        self.record_end = {}
        self.header = None
        self.bank_ready = 0

    def pulse(self, name, signal):
        if int(signal.value):
            self.events[name].append(self.clock)

    async def run(self):
        dut, top = self.dut, self.top
        ports = [(getattr(dut, f"s_ant{a}_tvalid"), getattr(dut, f"s_ant{a}_tready")) for a in range(self.num_antennas)]
        while True:
            await RisingEdge(dut.clk)
            self.clock += 1

            # Note the clock at which every antenna has delivered a vector
            for a, (valid, ready) in enumerate(ports):
                if int(valid.value) and int(ready.value):
                    self.accepted[a] += 1
            while len(self.vector_clock) < min(self.accepted):
                self.vector_clock.append(self.clock)

            # Note the unit-boundary pulses
            self.pulse("cand", top.cand_valid)
            self.pulse("acq", top.acq_valid)
            self.pulse("fine", top.fine_valid)
            self.pulse("burst", top.burst_valid)
            self.pulse("rotated", top.rot_desc_valid)
            self.pulse("bins", top.bin_desc_valid)
            if int(top.req_valid.value) and int(top.req_ready.value):
                self.events["request"].append(self.clock)
            ready = int(top.bank_ready.value)
            if ready & ~self.bank_ready:
                self.events["bank_ready"].append(self.clock)
            self.bank_ready = ready

            # Note the last beat of every record
            if int(dut.m_llr_tvalid.value) and int(dut.m_llr_tready.value):
                if int(dut.m_llr_tuser.value):
                    self.header = decode_header(int(dut.m_llr_tdata.value))
                if int(dut.m_llr_tlast.value) and self.header is not None:
                    self.record_end[(self.header["burst_id"], self.header["symbol"])] = self.clock
                    self.header = None

    def after(self, name, clock):
        """First event `name` at or after `clock`."""
        return next((c for c in self.events[name] if c >= clock), None)


def widest_config(log2, cp, symbols):
    """Four antennas at R = 4 on the widest legal band, which gives the smallest A_max of a prefix."""
    n_fft = 1 << log2
    half = 7 * n_fft // 16 - 1
    pairs = 4 if n_fft < 512 else 8
    bins = [int(k) for k in np.linspace(-half, half - 2, pairs).round()]
    bins = [k - 2 if k in (0, -1) else k for k in bins]
    return airif.make_config(fft_log2=log2, cp_len=cp, occ_half=half, pilot_bin=bins, num_symbols=symbols,
                             modulation=airif.QPSK, det_plateau=max(n_fft // 16, 8), tag=0x40 + log2)


async def measure_latency(dut, cfg, seed, check_acquisition, lead=600):
    """Send one full-load burst of `cfg` and check every data symbol against 2T + 600."""
    tb = Testbench(dut, build=BUILD, seed=seed)
    await tb.start()
    probe = Probe(dut, tb.num_antennas)
    cocotb.start_soon(probe.run())

    # Check timing and whole records here, and leave the bit-exact comparison to the other tests
    tb.bit_exact = False
    symbols = cfg["num_symbols"]
    await hm_regs.configure(tb, cfg)
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    period = 4 * (n_fft + cp)
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=37.3 * n_fft / 512, snr_db=30.0)], tb.num_antennas, tb.rng,
                                   lead=lead)
    start = stream.bursts[0].start
    tb.scoreboard.expect(ExpectedBurst(cfg, stream.bursts[0].burst))
    tb.log.info("N=%d CP=%d S=%d, burst start at vector %d, T=%d clocks", n_fft, cp, symbols, start, period)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    await tb.wait_records(symbols, 4 * period * (symbols + 8) + 20_000)
    await ClockCycles(dut.clk, 10)
    tb.assert_clean()
    assert tb.scoreboard.bit_errors == 0, f"{tb.scoreboard.bit_errors} bit errors at 30 dB"
    failures = []

    # Acquisition from the last training sample to the first CES1 request
    training_end = probe.vector_clock[start + 2 * n_fft - 1]
    steps = [(name, probe.after(name, training_end)) for name in ("cand", "acq", "fine", "burst", "request", "rotated")]
    for name, clock in steps:
        tb.log.info("  %-8s %6s clocks after the last training sample", name, "-" if clock is None else clock - training_end)
    ces1 = steps[4][1]
    subcarriers = len(airif.data_subcarriers(cfg))
    deadline = 3 * n_fft + 20 * cp - subcarriers + ACQ_MARGIN
    tb.log.info("acquisition: first CES1 request %d clocks after the last training sample, A_max %d", ces1 - training_end, deadline)
    if check_acquisition and ces1 - training_end > deadline:
        failures.append(f"first CES1 request {ces1 - training_end} clocks after training, deadline {deadline}")

    # Frames ahead of the first data symbol
    for number, name in enumerate(("CES1", "CES2", "data 0")):
        tb.log.info(
            "  %-6s request %6d, into the FFT %6d, first bin %6d",
            name,
            probe.events["request"][number] - training_end,
            probe.events["rotated"][number] - training_end,
            probe.events["bins"][number] - training_end,
        )
    ready = probe.after("bank_ready", ces1)
    tb.log.info("  channel estimate ready %d, %d clocks ahead of the first data bin", ready - training_end, probe.events["bins"][2] - ready)

    # Data symbols from the last useful sample to the last LLR
    bound = 2 * period + LATENCY_MARGIN
    requests = [c for c in probe.events["request"] if c >= ces1]
    worst = 0
    tb.log.info("symbol  request  latency  bound %d", bound)
    for d in range(symbols):
        last_sample = probe.vector_clock[start + 2 * n_fft + (d + 3) * (n_fft + cp) - 1]
        latency = probe.record_end[(0, d)] - last_sample
        worst = max(worst, latency)
        tb.log.info("%6d  %+7d  %7d", d, requests[d + 2] - last_sample, latency)
        if latency > bound:
            failures.append(f"symbol {d}: latency {latency} clocks, bound {bound}")
    steady = probe.record_end[(0, symbols - 1)] - probe.vector_clock[start + 2 * n_fft + (symbols + 2) * (n_fft + cp) - 1]
    tb.log.info("data latency: worst %d, last symbol %d, bound %d (4N + K + P + J = %d)", worst, steady, bound,
                4 * n_fft + subcarriers + PIPELINE + JOIN_CLOCKS)
    assert not failures, f"{len(failures)} latency failures, first: {failures[0]}"


@cocotb.test()
async def full_load_latency(dut):
    """N = 512, CP = 64, four antennas at R = 4: acquisition deadline and data latency of every symbol."""
    symbols = int(os.environ.get("HM_LATENCY_SYMBOLS", "24"))
    cfg = airif.make_config(num_symbols=symbols, modulation=airif.QPSK)
    await measure_latency(dut, cfg, seed=31, check_acquisition=True)


@cocotb.test()
async def smallest_prefix_latency(dut):
    """Smallest prefix N/16 on the widest band at full load: every data symbol within 2(N + CP)R + 600."""
    log2 = int(os.environ.get("HM_FFT_LOG2", "7"))
    symbols = int(os.environ.get("HM_LATENCY_SYMBOLS", "8"))
    cfg = widest_config(log2, (1 << log2) // 16, symbols)

    # Start the burst after the detector's blind time of 2N + 1 vectors after reset
    await measure_latency(dut, cfg, seed=40 + log2, check_acquisition=False, lead=2 * (1 << log2) + 600)
