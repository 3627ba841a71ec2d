"""Top-level tests of back-to-back cuts with no valid symbol."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles, RisingEdge

import hm_regs
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus
from hm_monitors import DESC_FIELDS, KIND_CES1, KIND_CES2, check_width, struct_width, unpack
from reconfig_tests import full_load_config

BUILD = int(os.environ.get("HM_BUILD", "0"))
SNR_DB = 30.0

CUT_FIELDS = (("replay", 1, False), ("burst_id", 8, False), ("last_valid", 10, False), ("none_valid", 1, False))
CHEST_PORTS = ("cut_valid_i", "cut_i", "desc_valid_i", "desc_i", "bank_valid_o", "bank_free_o", "error_o")

# Segments of the storm: P a burst cut by the next one before its first data symbol ends,
# F a training block cut off after 1.5 N, E the normal burst that closes the storm
STORM = "PFPPPPPFPPE"


def find_chest(top):
    """Handle of the channel estimator inside hm_top, found by its ports."""
    for child in top:
        try:
            if all(hasattr(child, name) for name in CHEST_PORTS):
                return child
        except (AttributeError, TypeError):
            continue
    return None


class StormProbe:
    """Clocks of CES frame requests, CES descriptors and cuts at the channel estimator, and its error pulses."""

    def __init__(self, dut, chest):
        self.dut = dut
        self.top = dut.u_top
        self.chest = chest
        self.clock = 0
        self.requests = []
        self.arrivals = []
        self.cuts = []
        self.errors = []
        check_width(chest.desc_i, DESC_FIELDS, "chest desc_i")
        check_width(chest.cut_i, CUT_FIELDS, "chest cut_i")
        self.desc_mask = (1 << struct_width(DESC_FIELDS)) - 1

    async def run(self):
        top, chest = self.top, self.chest
        while True:
            await RisingEdge(self.dut.clk)
            self.clock += 1
            if int(top.req_valid.value) and int(top.req_ready.value):
                desc = unpack(int(top.req.value) & self.desc_mask, DESC_FIELDS)
                if desc["kind"] in (KIND_CES1, KIND_CES2):
                    self.requests.append((self.clock, desc["replay"], desc["burst_id"], desc["kind"]))
            if int(chest.desc_valid_i.value):
                desc = unpack(int(chest.desc_i.value), DESC_FIELDS)
                if desc["kind"] in (KIND_CES1, KIND_CES2):
                    self.arrivals.append((self.clock, desc["replay"], desc["burst_id"], desc["kind"]))
            if int(chest.cut_valid_i.value):
                cut = unpack(int(chest.cut_i.value), CUT_FIELDS)
                self.cuts.append((self.clock, cut["replay"], cut["burst_id"], cut["none_valid"]))
            if int(chest.error_o.value):
                self.errors.append(self.clock)

    def flights(self, beats):
        """(burst id, kind, request clock, last-bin clock) of every CES frame, the last bin `beats` clocks after the first."""
        out = []
        arrivals = list(self.arrivals)
        for clock, replay, burst_id, kind in self.requests:
            match = next((a for a in arrivals if a[1:] == (replay, burst_id, kind) and a[0] > clock), None)
            if match is not None:
                arrivals.remove(match)
                out.append((burst_id, kind, clock, match[0] + beats - 1))
        return out


async def report_progress(tb, probe, every=50_000):
    """Log the cuts and records so far, because the storm runs for several minutes."""
    while True:
        await ClockCycles(tb.dut.clk, every)
        tb.log.info("clock %d: %d cuts at hm_chest, %d records received", probe.clock, len(probe.cuts), len(tb.decoder.records))


def storm_stream(tb, cfg, pattern, spacing):
    """One stream of the storm's segments; returns it and the start of every segment."""
    n_fft = airif.fft_size(cfg)
    re = [[] for _ in range(tb.num_antennas)]
    im = [[] for _ in range(tb.num_antennas)]
    placed = []
    for number, kind in enumerate(pattern):
        lead = 2 * n_fft + 600 if number == 0 else 0
        scenario = channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=SNR_DB)
        part = stimulus.burst_stream([cfg], [scenario], tb.num_antennas, tb.rng, lead=lead, tail=600 if kind == "E" else 0)
        burst = part.bursts[0]
        length = {"P": burst.start + spacing, "F": burst.start + n_fft + n_fft // 2, "E": part.length}[kind]
        offset = sum(len(x) for x in re[0])
        placed.append(stimulus.PlacedBurst(burst.burst, burst.scenario, offset + burst.start))
        for a in range(tb.num_antennas):
            re[a].append(part.re[a][:length])
            im[a].append(part.im[a][:length])
    re = [np.concatenate(x) for x in re]
    im = [np.concatenate(x) for x in im]
    return stimulus.Stream(re, im, placed)


@cocotb.test()
async def cut_storm(dut):
    """Back-to-back false starts and preemptions at CP = N/16, four antennas at R = 4, then a normal burst."""
    log2 = int(os.environ.get("HM_STORM_LOG2", "11"))
    tb = Testbench(dut, build=BUILD, seed=70 + log2, watchdog_cycles=400_000)
    await tb.start()
    chest = find_chest(dut.u_top)
    assert chest is not None, "hm_top has no channel estimator with the ports of the Channel estimator section"
    probe = StormProbe(dut, chest)
    cocotb.start_soon(probe.run())
    cocotb.start_soon(report_progress(tb, probe))
    cfg = full_load_config(log2, (1 << log2) // 16, tag=0x31, num_symbols=4)
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    n_act = len(airif.antennas(cfg))
    assert await hm_regs.configure(tb, cfg) == 0, "storm set rejected"

    # Start every cut burst's successor 2N + 104 vectors after it, so that the successor's lock
    # lands after the cut burst's CES2 request and before CES2's last bin reaches hm_chest
    spacing = 2 * n_fft + 104
    stream = storm_stream(tb, cfg, STORM, spacing)
    items = [ExpectedBurst(cfg, placed.burst) for placed in stream.bursts]
    for item in items:
        tb.scoreboard.expect(item)
    tb.log.info("storm %s at N=%d CP=%d, bursts %d vectors apart, %d vectors in all", STORM, n_fft, cp, spacing, stream.length)
    tb.send(stream.re, stream.im)
    run = tb.stream.run
    assert run is not None, "the model could not run over the storm"

    # Tie every segment to the burst the model admits near its start
    admitted = [t for t in run.bursts if t.admitted]
    ids = []
    for item, placed in zip(items, stream.bursts):
        trace = next((t for t in admitted if abs(t.start - placed.start) <= cfg["acq_window"]), None)
        item.locks = trace is not None
        ids.append(None if trace is None else trace.burst_id)
    cut_none = [t.burst_id for t in admitted if t.kept == 0]
    tb.log.info("model: segment burst ids %s, cut with none valid %s, %d false alarms", ids, cut_none, len(run.false_alarms))
    assert ids[-1] is not None and admitted[-1].kept is None, "the model does not receive the closing burst whole"
    assert len(cut_none) >= 6, f"the model cuts only {len(cut_none)} bursts with none valid"

    # Wait for the storm's abort records and the closing burst's records
    await tb.drain_inputs()
    count = len(tb.scoreboard.model)
    period = (n_fft + cp) * cfg["sample_period"]
    await tb.wait_records(count, 12 * period + 60_000)
    await ClockCycles(dut.clk, 2000)
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"

    # Count the cuts that met CES frames of their own burst in flight, and the most within one flight
    live_cuts = [(clock, burst_id) for clock, replay, burst_id, none_valid in probe.cuts if none_valid and not replay]
    flights = probe.flights(n_fft * n_act)
    in_flight = sorted({burst_id for clock, burst_id in live_cuts
                        for b, _, request, last in flights if b == burst_id and request < clock <= last})
    most = max((sum(1 for clock, _ in live_cuts if request < clock <= last) for _, _, request, last in flights), default=0)
    tb.log.info("cuts with none valid at hm_chest: %s", live_cuts)
    tb.log.info("CES frames (burst, kind, request, last bin): %s", flights)
    tb.log.info("%d live cuts with none valid, %d of them while the cut burst's CES frames were in flight %s, "
                "at most %d within one frame's flight", len(live_cuts), len(in_flight), in_flight, most)

    # Check that no CES frame went unplaced and that no bank is held after the storm
    chest_errors = await hm_regs.read(tb, "CNT_CHEST_ERRORS")
    banks = int(chest.bank_valid_o.value)
    tb.log.info("CNT_CHEST_ERRORS %d, error pulses at %s, banks valid 0x%x after the last record", chest_errors, probe.errors, banks)
    assert len(live_cuts) >= 6, f"only {len(live_cuts)} cuts with none valid reached hm_chest"
    assert len(in_flight) >= 6, f"only {len(in_flight)} cuts met CES frames of their burst in flight"
    assert chest_errors == 0 and not probe.errors, f"CNT_CHEST_ERRORS {chest_errors}"
    assert banks == 0, f"banks 0x{banks:x} still held after the last record"
    counters = {name: await hm_regs.read(tb, name) for name in ("CNT_BURSTS", "CNT_ABORTS", "CNT_DROPPED_SYMBOLS", "CNT_FALSE_ALARMS")}
    tb.log.info("counters %s", counters)
    want = {"CNT_BURSTS": len(admitted), "CNT_ABORTS": len(cut_none), "CNT_DROPPED_SYMBOLS": len(cut_none) * cfg["num_symbols"]}
    wrong = {name: (counters[name], value) for name, value in want.items() if counters[name] != value}
    assert not wrong, f"counters (read, expected): {wrong}"
    aborts = [r for r in tb.decoder.records if r.header["abort"]]
    assert len(aborts) == len(cut_none) and all(r.header["none_valid"] for r in aborts), \
        f"{len(aborts)} abort records, {len(cut_none)} cuts with none valid expected"
