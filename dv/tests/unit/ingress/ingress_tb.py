"""Directed tests of hm_ingress with cocotbext-axi sources on every antenna."""

import itertools
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource

from hm_struct import SAMPLE, pack_slots
from ingress_ref import DC_STATE_WIDTH, JOIN_SKEW, LANE_VISIBLE, DcModel, JoinRef, dc_correction, window_power

CLOCK_NS = 10
ANTENNAS = 4


class Bench:
    def __init__(self, dut, mask, fft_log2=7, cp=8):
        self.dut = dut
        self.mask = mask
        self.config = dict(fft_log2=fft_log2, cp_len=cp, sample_period=4, ant_mask=mask, acq_window=8)
        self.samples = []
        self.clip_events = [0] * ANTENNAS
        self.sources = []

    async def start(self, stall_timeout=0, clip_limit=4095, agc_target=1000, agc_enable=0, agc_step=4):
        dut = self.dut
        dut.rst_ni.value = 0
        dut.clk_i.value = 0
        dut.cfg_slots_i.value = pack_slots([self.config] * 4)
        dut.active_slot_i.value = 0
        dut.burst_active_i.value = 0
        dut.burst_start_i.value = 0
        dut.stall_timeout_i.value = stall_timeout
        dut.clip_limit_i.value = clip_limit
        dut.agc_enable_i.value = agc_enable
        dut.agc_target_i.value = agc_target
        dut.agc_step_i.value = agc_step
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
        self.sources = [
            AxiStreamSource(AxiStreamBus.from_prefix(dut, f"s{a}_axis"), dut.clk_i, dut.rst_ni,
                            reset_active_level=False)
            for a in range(ANTENNAS)
        ]
        for _ in range(3):
            await FallingEdge(dut.clk_i)
            assert int(dut.s0_axis_tready.value) == 0, "tready high in reset"
        dut.rst_ni.value = 1
        await Timer(1, unit="ns")
        assert int(dut.s0_axis_tready.value) == 0, "tready high before the first edge after reset"
        cocotb.start_soon(self.monitor())

    async def monitor(self):
        while True:
            await FallingEdge(self.dut.clk_i)
            if int(self.dut.rst_ni.value) == 0:
                continue
            if int(self.dut.smp_valid_o.value):
                self.samples.append(SAMPLE.unpack(self.dut.smp_o.value.to_unsigned()))
            events = self.dut.clip_event_o.value.to_unsigned()
            for a in range(ANTENNAS):
                self.clip_events[a] += events >> a & 1

    def send(self, antenna, values):
        data = b"".join((((im & 0xFFF) << 12) | (re & 0xFFF)).to_bytes(3, "little") for re, im in values)
        self.sources[antenna].send_nowait(AxiStreamFrame(data))

    async def wait_sent(self, extra=160, quiet=16, antennas=range(ANTENNAS)):
        """Wait until the given sources are idle and the join has drained its lanes."""
        for a in antennas:
            while self.sources[a].count() or self.sources[a].active:
                await ClockCycles(self.dut.clk_i, 8)
        idle = 0
        while idle < quiet:
            await FallingEdge(self.dut.clk_i)
            idle = 0 if int(self.dut.smp_valid_o.value) else idle + 1
        await ClockCycles(self.dut.clk_i, extra)

    def vectors(self):
        """Group output samples into vectors, checking order and flags."""
        groups = []
        current = []
        for sample in self.samples:
            current.append(sample)
            if sample["vector_last"]:
                groups.append(current)
                current = []
        assert not current, "trailing partial vector"
        for index, group in enumerate(groups):
            antennas = [s["antenna"] for s in group]
            assert antennas == sorted(antennas), f"vector {index} out of order {antennas}"
            assert len({s["time_index"] for s in group}) == 1, f"vector {index} mixes time indices"
        return groups


def drop_time(dut, antenna):
    return (dut.drop_time_o.value.to_unsigned() >> (24 * antenna)) & 0xFFFFFF


def crossing_vector(samples, antenna, limit):
    """Time index of the sample with which the clip count of `antenna` exceeds `limit`."""
    clipped = [s for s in samples if s["antenna"] == antenna and s["clipped"]]
    return clipped[limit]["time_index"]


def random_samples(rng, count, dc=(0, 0), spread=400):
    return [(max(-2047, min(2046, int(rng.gauss(dc[0], spread)))),
             max(-2047, min(2046, int(rng.gauss(dc[1], spread))))) for _ in range(count)]


@cocotb.test()
async def join_dc_power(dut):
    """Four antennas with DC offsets and random pauses that back the lanes up: order, DC removal and power."""
    rng = random.Random(1)
    bench = Bench(dut, 0b1111)
    await bench.start()
    count = 600
    offsets = [(300, -200), (0, 0), (-500, 100), (50, 700)]
    inputs = [random_samples(rng, count, offsets[a]) for a in range(ANTENNAS)]
    # Pause the four sources together, because the join pairs streams by time
    pattern = [rng.random() < 0.6 for _ in range(97)]
    for a, source in enumerate(bench.sources):
        source.set_pause_generator(itertools.cycle(pattern))
        bench.send(a, inputs[a])
    dut._log.info("sending %d samples per antenna with random pauses", count)
    await bench.wait_sent()
    groups = bench.vectors()
    assert len(groups) == count, f"{len(groups)} vectors out of {count}"
    models = [DcModel() for _ in range(ANTENNAS)]
    for t, group in enumerate(groups):
        assert group[0]["time_index"] == t
        for a, sample in enumerate(group):
            expected = models[a].step(*inputs[a][t])
            assert (sample["re"], sample["im"]) == expected, f"vector {t} antenna {a}: {sample} vs {expected}"
            assert not sample["substituted"] and not sample["clipped"]
    dut._log.info("%d vectors in order, DC removal bit-exact", count)
    power = dut.power_o.value.to_unsigned()
    for a in range(ANTENNAS):
        window = [(g[a]["re"], g[a]["im"]) for g in groups[256:512]]
        assert (power >> (16 * a)) & 0xFFFF == window_power(window), f"power of antenna {a}"
    dut._log.info("power of the second window matches on every antenna")


@cocotb.test()
async def stall_drop(dut):
    """Antenna 2 goes silent: stalled, substituted and dropped for the rest of the burst."""
    rng = random.Random(2)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=40)
    for a in range(ANTENNAS):
        bench.send(a, random_samples(rng, 100))
    await bench.wait_sent()
    dut.burst_active_i.value = 1
    for a in (0, 1, 3):
        bench.send(a, random_samples(rng, 300))
    dut._log.info("antenna 2 silent during a burst")
    await bench.wait_sent()
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled"
    assert dut.ant_dropped_o.value.to_unsigned() == 0b0100, "antenna 2 not dropped"
    groups = bench.vectors()
    assert len(groups) == 400, f"{len(groups)} vectors, the stream did not keep flowing"
    substituted = [g[2]["substituted"] for g in groups]
    assert not any(substituted[:100]) and all(substituted[100:]), "substitution pattern"
    assert all(g[2]["re"] == 0 and g[2]["im"] == 0 for g in groups[100:])
    first = groups[100][2]["time_index"]
    assert drop_time(dut, 2) == first, f"drop vector {drop_time(dut, 2)}, first substituted {first}"
    assert dut.drop_whole_o.value.to_unsigned() == 0, "a drop inside the burst marked whole"
    dut._log.info("300 vectors with antenna 2 substituted by zeros, drop vector %d", first)



@cocotb.test()
async def rejoin_after_burst(dut):
    """After the burst, antenna 2 is joined again at the first vector that pairs its sample."""
    rng = random.Random(2)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=40)
    pace(bench.sources)
    for a in range(ANTENNAS):
        bench.send(a, random_samples(rng, 100))
    await bench.wait_sent()
    dut.burst_active_i.value = 1
    for a in (0, 1, 3):
        bench.send(a, random_samples(rng, 300))
    dut._log.info("antenna 2 silent during a burst")
    await bench.wait_sent()
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled"
    assert dut.ant_dropped_o.value.to_unsigned() == 0b0100, "antenna 2 not dropped"
    groups = bench.vectors()
    assert len(groups) == 400, f"{len(groups)} vectors, the stream did not keep flowing"
    substituted = [g[2]["substituted"] for g in groups]
    assert not any(substituted[:100]) and all(substituted[100:]), "substitution pattern"
    assert all(g[2]["re"] == 0 and g[2]["im"] == 0 for g in groups[100:])
    first = groups[100][2]["time_index"]
    assert drop_time(dut, 2) == first, f"drop vector {drop_time(dut, 2)}, first substituted {first}"
    assert dut.drop_whole_o.value.to_unsigned() == 0, "a drop inside the burst marked whole"
    dut._log.info("300 vectors with antenna 2 substituted by zeros, drop vector %d", first)

    # Samples flowing again inside the burst do not bring it back
    bench.send(2, random_samples(rng, 20))
    await bench.wait_sent()
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "rejoined inside a burst"

    # Idle again: the drop clears, and antenna 2 is joined on its first paired sample
    dut.burst_active_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    assert dut.ant_dropped_o.value.to_unsigned() == 0, "drop not cleared at burst end"
    bench.samples = []
    for a in range(ANTENNAS):
        bench.send(a, random_samples(rng, 400))
    await bench.wait_sent()
    assert dut.ant_stalled_o.value.to_unsigned() == 0, "antenna 2 did not rejoin"
    groups = bench.vectors()
    assert len(groups) > 150 and not any(s["substituted"] for g in groups[-150:] for s in g)
    dut._log.info("antenna 2 rejoined after the burst, %d whole vectors after the flush", len(groups))


def index_samples(rng, count, base=-600):
    """Samples whose I value carries their index, so the join order can be read back."""
    return [(base + j, rng.randint(-300, 300)) for j in range(count)]


def pace(sources, period=4, delays=(0, 0, 0, 0)):
    """One beat every `period` clocks on every source, each delayed by its own clocks."""
    for source, delay in zip(sources, delays):
        pattern = [True] * period
        pattern[delay % period] = False
        source.set_pause_generator(itertools.cycle(pattern))


def decode(samples, models, base=-600):
    """Undo the DC removal with the reference and return (antenna, index) per output sample.

    Substituted samples decode to None. The reference DC state moves only outside bursts,
    and the caller says which samples were emitted in a burst.
    """
    out = []
    for sample, in_burst in samples:
        if sample["substituted"]:
            out.append((sample["antenna"], None))
            continue
        model = models[sample["antenna"]]
        raw = []
        for component, value in enumerate((sample["re"], sample["im"])):
            raw.append(value + dc_correction(model.state[component]))
        model.step(*raw, update=not in_burst)
        out.append((sample["antenna"], raw[0] - base))
    return out


@cocotb.test()
async def dead_antenna_later_bursts(dut):
    """Antenna 2 dies in a burst, later bursts run on three antennas, then it rejoins when idle."""
    rng = random.Random(6)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=40)
    pace(bench.sources)
    models = [DcModel() for _ in range(ANTENNAS)]
    tagged = []

    async def run_phase(counts, burst, label):
        bench.samples = []
        dut.burst_active_i.value = int(burst)
        await ClockCycles(dut.clk_i, 2)
        for a in range(ANTENNAS):
            if counts[a]:
                bench.send(a, index_samples(rng, counts[a]))
        await bench.wait_sent()
        groups = bench.vectors()
        tagged.extend((s, burst) for g in groups for s in g)
        decoded = decode([(s, burst) for g in groups for s in g], models)
        dut._log.info("%s: %d vectors, stalled %s, dropped %s", label, len(groups),
                      dut.ant_stalled_o.value, dut.ant_dropped_o.value)
        return groups, [decoded[i:i + ANTENNAS] for i in range(0, len(decoded), ANTENNAS)]

    # Burst on four antennas, antenna 2 dies after 120 samples
    groups, decoded = await run_phase([300, 300, 120, 300], True, "burst with antenna 2 dying")
    assert len(groups) == 300, "the stream did not keep flowing after antenna 2 died"
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100
    assert dut.ant_dropped_o.value.to_unsigned() == 0b0100
    for t, vector in enumerate(decoded):
        expected = [t, t, t if t < 120 else None, t]
        assert [index for _, index in vector] == expected, f"vector {t}: {vector}"
    dut._log.info("120 whole vectors, then 180 with antenna 2 substituted")

    # Idle gap, then two later bursts on the three live antennas
    dut.burst_active_i.value = 0
    await ClockCycles(dut.clk_i, 100)
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "stall cleared without samples"
    assert dut.ant_dropped_o.value.to_unsigned() == 0, "drop not cleared at burst end"
    for burst in range(2):
        groups, decoded = await run_phase([200, 200, 0, 200], True, f"later burst {burst}")
        assert len(groups) == 200, f"later burst {burst} lost vectors"
        for t, vector in enumerate(decoded):
            assert [index for _, index in vector] == [t, t, None, t], f"later burst {burst}, vector {t}"
        assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled in a later burst"
        assert dut.ant_dropped_o.value.to_unsigned() == 0b0100, "antenna 2 not dropped in a later burst"
        dut.burst_active_i.value = 0
        await ClockCycles(dut.clk_i, 50)

    # Antenna 2 comes back while idle and is joined on the same instant as the others
    groups, decoded = await run_phase([300, 300, 300, 300], False, "idle with antenna 2 back")
    assert dut.ant_stalled_o.value.to_unsigned() == 0, "antenna 2 did not rejoin"
    whole = [v for v in decoded if all(index is not None for _, index in v)]
    assert len(whole) >= 250, f"only {len(whole)} whole vectors after the rejoin"
    assert whole == decoded[len(decoded) - len(whole):], "a substituted vector after a whole one"
    for vector in whole:
        indices = [index for _, index in vector]
        assert len(set(indices)) == 1, f"streams not realigned: {vector}"
    assert [v[0][1] for v in whole] == list(range(whole[0][0][1], 300)), "indices not consecutive"
    dut._log.info("antenna 2 rejoined, %d aligned whole vectors from index %d", len(whole), whole[0][0][1])


def stop_after_one(period=4):
    """Pause flags of a source that sends one more sample and then never again."""
    yield from [True] * (period - 1)
    yield False
    while True:
        yield True


async def count_refusals(dut, antennas, refused):
    """Count the clocks in which a source offered a sample and ready was low."""
    while True:
        await RisingEdge(dut.clk_i)
        if not int(dut.rst_ni.value):
            continue
        for a in antennas:
            if int(getattr(dut, f"s{a}_axis_tvalid").value) and not int(getattr(dut, f"s{a}_axis_tready").value):
                refused[a] += 1


async def watch_samples(dut, observed):
    """Collect every output sample with the burst_active_i level sampled at its output edge."""
    while True:
        await RisingEdge(dut.clk_i)
        burst = int(dut.burst_active_i.value)
        await FallingEdge(dut.clk_i)
        if int(dut.smp_valid_o.value):
            observed.append((SAMPLE.unpack(dut.smp_o.value.to_unsigned()), burst))


async def dead_antenna_at_reset_timeout(dut, seed, delays, stop_in_burst):
    """Antenna 2 stops for good with samples still queued, at R = 4 and the reset timeout of 256 clocks."""
    rng = random.Random(seed)
    healthy = (0, 1, 3)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=256)
    pace(bench.sources, delays=delays)
    refused = [0] * ANTENNAS
    cocotb.start_soon(count_refusals(dut, range(ANTENNAS), refused))

    # Run one burst on all four antennas
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, index_samples(rng, 400))
    await bench.wait_sent()
    assert len(bench.vectors()) == 400 and dut.ant_stalled_o.value.to_unsigned() == 0
    dut.burst_active_i.value = int(stop_in_burst)
    await ClockCycles(dut.clk_i, 40)
    dut._log.info("400 whole vectors, stopping antenna 2 %s a burst", "inside" if stop_in_burst else "outside")

    # Stop antenna 2 with samples queued, the others run two bursts
    bench.samples = []
    observed = []
    cocotb.start_soon(watch_samples(dut, observed))
    bench.sources[2].set_pause_generator(stop_after_one())
    count = 1200
    for a in range(ANTENNAS):
        bench.send(a, index_samples(rng, count))
    start = get_sim_time("ns")
    stalled_at = None
    dropped_seen = 0
    for step in range(count // 50):
        await ClockCycles(dut.clk_i, 200)
        if step % 12 == 4:
            dut.burst_active_i.value = 1
        elif step % 12 == 10:
            dut.burst_active_i.value = 0
        stalled = dut.ant_stalled_o.value.to_unsigned()
        if stalled_at is None and stalled:
            stalled_at = int(get_sim_time("ns") - start) // CLOCK_NS
        dropped_seen |= dut.ant_dropped_o.value.to_unsigned()
    levels = [int(dut.u_dut.g_lane[a].u_fifo.count_o.value) for a in healthy]
    dut._log.info("lane levels of the healthy antennas before the end of the input: %s", levels)
    await bench.wait_sent(antennas=healthy)
    elapsed = int(get_sim_time("ns") - start) // CLOCK_NS
    dut._log.info("healthy lanes drained after %d clocks, antenna 2 stalled by clock %s, refusals %s",
                  elapsed, stalled_at, refused)

    # The healthy antennas are never held off, antenna 2 is substituted
    assert all(refused[a] == 0 for a in healthy), f"healthy antennas held off: {refused}"
    assert bench.sources[2].count() or bench.sources[2].active, "antenna 2 was expected to keep its queue"
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled"
    assert stalled_at is not None and stalled_at <= 400, f"antenna 2 stalled only by clock {stalled_at}"
    assert dropped_seen == 0b0100, f"drops seen {dropped_seen:04b}, expected antenna 2 only"
    groups = bench.vectors()
    assert len(groups) == count, f"{len(groups)} vectors out of {count}"
    models = [DcModel() for _ in range(ANTENNAS)]
    decoded = decode(observed, models)
    for t in range(count):
        expected = [t, t, t if t == 0 else None, t]
        assert [index for _, index in decoded[4 * t:4 * t + 4]] == expected, f"vector {t}"
    dut._log.info("%d vectors, antenna 2 substituted from vector 1 on", count)


@cocotb.test()
async def dead_antenna_reset_timeout_idle(dut):
    """At the reset stall timeout, antenna 2 stops between bursts and never holds off the others."""
    await dead_antenna_at_reset_timeout(dut, 9, (0, 0, 0, 0), stop_in_burst=False)


@cocotb.test()
async def dead_antenna_reset_timeout_skewed(dut):
    """The same inside a burst, with the sources three clocks apart."""
    await dead_antenna_at_reset_timeout(dut, 10, (3, 0, 1, 2), stop_in_burst=True)


@cocotb.test()
async def rejoin_skewed_stream(dut):
    """Antenna 2 returns one clock behind the others, inside the realignment window."""
    rng = random.Random(7)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=40)
    pace(bench.sources, delays=(0, 0, 1, 0))
    for a in (0, 1, 3):
        bench.send(a, index_samples(rng, 400))
    await ClockCycles(dut.clk_i, 400)
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled while idle"
    dut._log.info("antenna 2 stalled while idle, sending it again one clock behind the others")
    bench.send(2, index_samples(rng, 250))
    await ClockCycles(dut.clk_i, 600)
    assert dut.ant_late_o.value.to_unsigned() == 0, "antenna 2 not joined again"
    await bench.wait_sent()
    models = [DcModel() for _ in range(ANTENNAS)]
    decoded = decode([(s, False) for g in bench.vectors() for s in g], models)
    vectors = [decoded[i:i + ANTENNAS] for i in range(0, len(decoded), ANTENNAS)]
    whole = [v for v in vectors if all(index is not None for _, index in v)]
    assert len(whole) >= 200, f"only {len(whole)} whole vectors after the rejoin"
    for a in range(ANTENNAS):
        indices = [v[a][1] for v in whole]
        assert indices == list(range(indices[0], indices[0] + len(indices))), f"antenna {a} skipped"
    dut._log.info("antenna 2 rejoined, %d whole vectors, index offset of antenna 2: %d", len(whole),
                  whole[0][2][1] - whole[0][0][1])


@cocotb.test()
async def clip_drop(dut):
    """Full-scale samples on antenna 1 above the clip limit within one symbol drop it."""
    rng = random.Random(3)
    bench = Bench(dut, 0b0011)
    await bench.start(clip_limit=5)
    dut.burst_active_i.value = 1
    await ClockCycles(dut.clk_i, 2)
    quiet = random_samples(rng, 120, spread=200)
    loud = list(quiet)
    for index in range(10, 70, 6):
        loud[index] = (2047, loud[index][1])
    bench.send(0, quiet)
    bench.send(1, loud)
    await bench.wait_sent()
    assert bench.clip_events == [0, 10, 0, 0], f"clip events {bench.clip_events}"
    assert sum(s["clipped"] for s in bench.samples) == 10
    assert dut.ant_dropped_o.value.to_unsigned() == 0b0010, "antenna 1 not dropped"
    crossing = crossing_vector(bench.samples, 1, 5)
    assert drop_time(dut, 1) == crossing, f"drop vector {drop_time(dut, 1)}, crossing sample in {crossing}"
    dut._log.info("antenna 1 dropped after 10 clips within one symbol period at vector %d, antenna 0 kept",
                  crossing)
    dut.burst_active_i.value = 0
    await ClockCycles(dut.clk_i, 2)
    assert dut.ant_dropped_o.value.to_unsigned() == 0


@cocotb.test()
async def agc_loop(dut):
    """A loud input steps the gain down once per window and freezes in a burst."""
    rng = random.Random(4)
    bench = Bench(dut, 0b0001)
    await bench.start(agc_enable=1, agc_target=1000)
    gains = []
    for window in range(5):
        if window == 3:
            dut.burst_active_i.value = 1
        bench.send(0, random_samples(rng, 256, spread=900))
        await bench.wait_sent(extra=20)
        gains.append(dut.agc_gain_o.value.to_unsigned())
    dut._log.info("gain after each window: %s", gains)
    assert gains == [60, 56, 52, 52, 52], f"gain sequence {gains}"


@cocotb.test()
async def agc_step_register(dut):
    """STEP clamps the table's change: coarse moves by min(STEP, 4), fine by min(STEP, 1), 0 holds."""
    rng = random.Random(6)
    bench = Bench(dut, 0b0001)
    await bench.start(agc_enable=1, agc_target=1000, agc_step=3)

    # Pick the rule by the target: 1000 is far below the window power, 2500 within 4x of it
    plan = [(3, 1000, "coarse"), (3, 2500, "fine"), (0, 1000, "coarse"), (9, 1000, "coarse"),
            (1, 1000, "coarse"), (15, 2500, "fine")]
    gain = dut.agc_gain_o.value.to_unsigned()
    for step, target, rule in plan:
        dut.agc_step_i.value = step
        dut.agc_target_i.value = target
        bench.send(0, random_samples(rng, 256, spread=600))
        await bench.wait_sent(extra=20)
        power = dut.power_o.value.to_unsigned() & 0xFFFF
        now = dut.agc_gain_o.value.to_unsigned()
        dut._log.info("step %d, target %d, window power %d: gain %d -> %d", step, target, power, gain, now)
        if rule == "coarse":
            assert power >= 4 * target, f"window power {power} misses the coarse rule"
            change = -min(step, 4)
        else:
            assert 4 * power >= 5 * target and power < 4 * target, f"window power {power} misses the fine rule"
            change = -min(step, 1)
        assert now - gain == change, f"step {step}, power {power}: change {now - gain}, expected {change}"
        gain = now


@cocotb.test()
async def reset_mid_traffic(dut):
    """Reset while streaming: ready falls, output stops, time restarts at zero."""
    rng = random.Random(5)
    bench = Bench(dut, 0b1111)
    await bench.start()
    for a in range(ANTENNAS):
        bench.send(a, random_samples(rng, 400))
    await ClockCycles(dut.clk_i, 300)
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert int(dut.s0_axis_tready.value) == 0 and not int(dut.smp_valid_o.value)
    for source in bench.sources:
        source.clear()
    dut.rst_ni.value = 1
    bench.samples = []
    for a in range(ANTENNAS):
        bench.send(a, random_samples(rng, 50))
    await bench.wait_sent()
    groups = bench.vectors()
    assert groups and groups[0][0]["time_index"] == 0, "time index did not restart"
    dut._log.info("%d vectors after reset, first time index 0", len(groups))


def expected_dc_stream(samples, freeze_of):
    """Reference outputs and final DC states when sample i freezes iff freeze_of(i) is set."""
    models = [DcModel() for _ in range(ANTENNAS)]
    outputs = []
    for index, (antenna, raw) in enumerate(samples):
        outputs.append(models[antenna].step(*raw, update=not freeze_of(index)))
    return outputs, [m.state for m in models]


@cocotb.test()
async def dc_freeze_timing(dut):
    """burst_active_i toggles at random clocks: every sample freezes by the value sampled at its output edge."""
    rng = random.Random(8)
    bench = Bench(dut, 0b1111)
    await bench.start()
    pace(bench.sources)
    count = 1500
    inputs = [[(rng.randint(-1800, 1800), rng.randint(-1800, 1800)) for _ in range(count)]
              for _ in range(ANTENNAS)]
    observed = []

    async def toggle():
        level = 0
        while True:
            await ClockCycles(dut.clk_i, rng.randint(1, 13), rising=False)
            level ^= 1
            dut.burst_active_i.value = level

    cocotb.start_soon(watch_samples(dut, observed))
    toggler = cocotb.start_soon(toggle())
    for a in range(ANTENNAS):
        bench.send(a, inputs[a])
    dut._log.info("%d vectors per antenna, burst_active_i toggling every 1 to 13 clocks", count)
    await bench.wait_sent(extra=8)
    toggler.cancel()
    dut.burst_active_i.value = 0
    assert len(observed) == ANTENNAS * count, f"{len(observed)} samples out of {ANTENNAS * count}"

    samples = [(s["antenna"], inputs[s["antenna"]][s["time_index"]]) for s, _ in observed]
    frozen = [burst for _, burst in observed]
    rises = sum(1 for i in range(1, len(frozen)) if frozen[i] and not frozen[i - 1])
    dut._log.info("%d samples, %d frozen, %d rises of burst_active_i between samples", len(frozen),
                  sum(frozen), rises)
    expected, states = expected_dc_stream(samples, lambda i: frozen[i])
    got = [(s["re"], s["im"]) for s, _ in observed]
    mismatches = [i for i in range(len(got)) if got[i] != expected[i]]
    assert not mismatches, f"{len(mismatches)} samples differ, first {mismatches[0]}"
    cond = dut.u_dut.u_cond
    width = DC_STATE_WIDTH
    for a in range(ANTENNAS):
        for name, component in (("dc_re_q", 0), ("dc_im_q", 1)):
            word = (getattr(cond, name).value.to_unsigned() >> (width * a)) & ((1 << width) - 1)
            state = word - (1 << width) if word >> (width - 1) else word
            assert state == states[a][component], f"DC state {name} of antenna {a}"
    dut._log.info("every output and the final DC states match the freeze rule")

    # Check that a freeze one sample early or late would have been seen
    for shift in (-1, 1):
        shifted, _ = expected_dc_stream(samples, lambda i: frozen[min(max(i + shift, 0), len(frozen) - 1)])
        differ = sum(1 for i in range(len(got)) if got[i] != shifted[i])
        assert differ, f"a freeze shifted by {shift} sample gives the same outputs"
        dut._log.info("freeze shifted by %+d sample: %d outputs would differ", shift, differ)


async def stalled_lane_holdoff(dut, timeout, count=400):
    """Clocks in which a healthy antenna paced at R = 4 is held off while antenna 2 times out."""
    rng = random.Random(9)
    bench = Bench(dut, 0b1111)
    await bench.start(stall_timeout=timeout)
    pace(bench.sources)
    held = [0] * ANTENNAS

    for a in range(ANTENNAS):
        bench.send(a, index_samples(rng, 50))
    await bench.wait_sent()
    watcher = cocotb.start_soon(count_refusals(dut, range(ANTENNAS), held))
    dut.burst_active_i.value = 1
    for a in (0, 1, 3):
        bench.send(a, index_samples(rng, count))
    await bench.wait_sent()
    watcher.cancel()
    assert dut.ant_stalled_o.value.to_unsigned() == 0b0100, "antenna 2 not stalled"
    groups = bench.vectors()
    assert len(groups) == 50 + count, f"{len(groups)} vectors out of {50 + count}"
    assert all(g[2]["substituted"] for g in groups[50:]), "antenna 2 not substituted"
    return held


@cocotb.test()
async def stall_cover(dut):
    """The reset stall timeout of 256 clocks at R = 4 never holds off the healthy antennas."""
    held = await stalled_lane_holdoff(dut, 64 * 4)
    dut._log.info("timeout 256 clocks: held-off clocks per antenna %s", held)
    assert held == [0] * ANTENNAS, f"healthy antennas held off: {held}"


# Exact checks of the join against the reference

PERIOD_VECTORS = 128 + 8


def coded(index, clip=False):
    """Sample whose Q value and I value carry its index; a clipped one has I at full scale."""
    high = (index // 2000) % 8
    return (2047 if clip else high * 100 - 350, index % 2000 - 1000)


def index_of(raw):
    re, im = raw
    high = 0 if re == 2047 else (re + 350) // 100
    return high * 2000 + im + 1000


class Recorder:
    """Port traffic and outputs in every clock, sampled at the falling edge."""

    def __init__(self, dut):
        self.dut = dut
        self.clock = 0
        self.accepts = [[] for _ in range(ANTENNAS)]
        self.outputs = []
        self.stalled = []
        self.dropped = []
        self.burst = []
        self.start = []
        self.refused = [0] * ANTENNAS
        self.watch = range(ANTENNAS)

    async def run(self):
        dut = self.dut
        valid = [getattr(dut, f"s{a}_axis_tvalid") for a in range(ANTENNAS)]
        ready = [getattr(dut, f"s{a}_axis_tready") for a in range(ANTENNAS)]
        while True:
            await FallingEdge(dut.clk_i)
            if not int(dut.rst_ni.value):
                continue
            n = self.clock
            for a in range(ANTENNAS):
                offered = int(valid[a].value)
                taken = offered and int(ready[a].value)
                if taken:
                    self.accepts[a].append(n)
                elif offered and a in self.watch:
                    self.refused[a] += 1
            if int(dut.smp_valid_o.value):
                self.outputs.append((n, SAMPLE.unpack(dut.smp_o.value.to_unsigned())))
            self.stalled.append(dut.ant_stalled_o.value.to_unsigned())
            self.dropped.append(dut.ant_dropped_o.value.to_unsigned())
            self.burst.append(int(dut.burst_active_i.value))
            self.start.append(int(dut.burst_start_i.value))
            self.clock += 1

    def decoded(self):
        """(clock, antenna, index or None, time index, last) of every output sample, DC removal undone."""
        models = [DcModel() for _ in range(ANTENNAS)]
        out = []
        for n, sample in self.outputs:
            a = sample["antenna"]
            index = None
            if not sample["substituted"]:
                model = models[a]
                raw = [value + dc_correction(model.state[c]) for c, value in enumerate((sample["re"], sample["im"]))]
                model.step(*raw, update=not self.burst[n - 1])
                index = index_of(raw)
            out.append((n, a, index, sample["time_index"], sample["vector_last"]))
        return out


async def start_recorded(dut, mask=0b1111, **settings):
    bench = Bench(dut, mask)
    await bench.start(**settings)
    recorder = Recorder(dut)
    cocotb.start_soon(recorder.run())
    return bench, recorder


def paced_offsets(period=4, offset=0, holds=()):
    """One beat every `period` clocks after `offset` idle clocks, with (after beat, clocks) holds."""
    for _ in range(offset):
        yield True
    holds = sorted(holds)
    sent = 0
    while True:
        while holds and holds[0][0] == sent:
            for _ in range(holds.pop(0)[1]):
                yield True
        for _ in range(period - 1):
            yield True
        yield False
        sent += 1


def set_level(dut, name, value):
    getattr(dut, name).value = value


async def pulse_start(dut):
    """One clock of burst_start_i, driven from a rising edge like the other inputs."""
    await RisingEdge(dut.clk_i)
    dut.burst_start_i.value = 1
    await RisingEdge(dut.clk_i)
    dut.burst_start_i.value = 0


def compare_with_reference(dut, recorder, ref, clipped=None, settle=0, sent=None):
    """Every output sample and every flag level must equal the reference, clock for clock.

    `sent` maps the reference's sample numbers to the codes each antenna sent, where a
    test skips codes.
    """
    clocks = recorder.clock
    emitted, stalled, dropped, _ = ref.run(recorder.accepts, clocks, lambda n: bool(recorder.burst[n]),
                                           lambda n: bool(recorder.start[n]), clipped)
    emitted = [e for e in emitted if e[0] < clocks]
    if sent is not None:
        emitted = [(n, a, None if i is None else sent[a][i], t, last) for n, a, i, t, last in emitted]
    got = recorder.decoded()
    dut._log.info("comparing %d output samples and %d clocks of flags with the reference", len(got), clocks)
    for number, (mine, want) in enumerate(zip(got, emitted)):
        assert mine == want, f"output sample {number}: {mine}, reference {want}"
    assert len(got) == len(emitted), f"{len(got)} output samples, reference {len(emitted)}"
    for n in range(settle, clocks):
        assert recorder.stalled[n] == stalled[n], f"clock {n}: ant_stalled_o {recorder.stalled[n]:04b}, reference {stalled[n]:04b}"
        assert recorder.dropped[n] == dropped[n], f"clock {n}: ant_dropped_o {recorder.dropped[n]:04b}, reference {dropped[n]:04b}"
    return got


def vector_starts(decoded):
    """Clock of the first output sample of every vector, by time index."""
    starts = {}
    for n, _, _, t, _ in decoded:
        starts.setdefault(t, n)
    return starts


@cocotb.test()
async def late_antenna_keeps_timing(dut):
    """Antenna 2 stops inside a burst: zeros from the missed vector on, timing and healthy sources untouched."""
    timeout = 100
    bench, recorder = await start_recorded(dut, stall_timeout=timeout)
    count, stop = 600, 150
    for a, source in enumerate(bench.sources):
        source.set_pause_generator(paced_offsets(offset=a % 2))
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(stop if a == 2 else count)])
    dut._log.info("four antennas paced at R = 4, antenna 2 stops after %d samples, stall timeout %d", stop, timeout)
    await bench.wait_sent(antennas=(0, 1, 3))
    got = compare_with_reference(dut, recorder, JoinRef(0b1111, stall_timeout=timeout))

    # The healthy antennas set the timing before and after the stop
    starts = vector_starts(got)
    for t in range(count):
        want = min(recorder.accepts[a][t] for a in (0, 1, 3)) + JOIN_SKEW + LANE_VISIBLE + 2
        assert starts[t] == want, f"vector {t} leaves in clock {starts[t]}, healthy timing gives {want}"
    gaps = {starts[t + 1] - starts[t] for t in range(count - 1)}
    assert gaps == {4}, f"vector spacing {sorted(gaps)}"
    assert recorder.refused == [0] * ANTENNAS, f"sources held off: {recorder.refused}"
    late_from = next(t for n, a, index, t, _ in got if a == 2 and index is None)
    assert late_from == stop, f"antenna 2 substituted from vector {late_from}"
    dut._log.info("%d vectors one every 4 clocks, antenna 2 substituted from vector %d, no source held off",
                  count, late_from)


@cocotb.test()
async def second_stall_before_rejoin(dut):
    """Antennas 1 and 3 fall out one after the other; 1 returns between bursts, 3 stays out of the next burst."""
    timeout = 60
    bench, recorder = await start_recorded(dut, stall_timeout=timeout)
    for source in bench.sources:
        source.set_pause_generator(paced_offsets())

    # Burst: antenna 1 loses 10 samples in a 40-clock gap and comes back, antenna 3 stops at sample 180
    dut.burst_active_i.value = 1
    bench.sources[1].set_pause_generator(paced_offsets(holds=[(100, 40)]))
    sent = [list(range(400)) for _ in range(ANTENNAS)]
    sent[1] = list(range(100)) + list(range(110, 400))
    sent[3] = list(range(180))
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in sent[a]])
    await ClockCycles(dut.clk_i, 1400)
    stalled = dut.ant_stalled_o.value.to_unsigned()
    dropped = dut.ant_dropped_o.value.to_unsigned()
    dut._log.info("in the burst: stalled %s, dropped %s", f"{stalled:04b}", f"{dropped:04b}")
    assert dropped == 0b1010 and stalled == 0b1000, "antenna 1 late and back, antenna 3 stalled"

    # Idle: antenna 1 delivers, so it is realigned; antenna 3 stays late and stalled
    await bench.wait_sent(antennas=(0, 1, 2))
    dut.burst_active_i.value = 0
    for a in (0, 1, 2):
        bench.send(a, [coded(k) for k in range(400, 700)])
        sent[a] += list(range(400, 700))
    await bench.wait_sent(antennas=(0, 1, 2))
    assert dut.ant_stalled_o.value.to_unsigned() == 0b1000, "antenna 3 not stalled while idle"

    # Next burst: antenna 3 dropped from its first clock, antenna 1 joined
    dut.burst_active_i.value = 1
    for a in (0, 1, 2):
        bench.send(a, [coded(k) for k in range(700, 900)])
        sent[a] += list(range(700, 900))
    await bench.wait_sent(antennas=(0, 1, 2))
    assert dut.ant_dropped_o.value.to_unsigned() == 0b1000, "only antenna 3 dropped in the next burst"
    got = compare_with_reference(dut, recorder, JoinRef(0b1111, stall_timeout=timeout), sent=sent)
    last_burst = [e for e in got if recorder.burst[e[0] - 2]][-400:]
    assert all(index is not None for _, a, index, _, _ in last_burst if a == 1), "antenna 1 not joined again"
    assert all(index is None for _, a, index, _, _ in last_burst if a == 3), "antenna 3 not substituted"
    assert recorder.refused[0] == recorder.refused[2] == 0, f"healthy sources held off: {recorder.refused}"
    dut._log.info("second stall, realignment of antenna 1 and the next burst match the reference")


@cocotb.test()
async def clip_drop_during_stall(dut):
    """Antenna 0 clips over the limit while antenna 2 is late; a new burst clears the clip drop only."""
    limit = 5
    bench, recorder = await start_recorded(dut, stall_timeout=50, clip_limit=limit)
    for source in bench.sources:
        source.set_pause_generator(paced_offsets())
    clips = set(range(300, 300 + 8 * 10, 10))
    clipped = [[k in clips if a == 0 else False for k in range(900)] for a in range(ANTENNAS)]
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k, clip=clipped[a][k]) for k in range(200 if a == 2 else 900)])
    await ClockCycles(dut.clk_i, 4 * 420)
    dropped = dut.ant_dropped_o.value.to_unsigned()
    dut._log.info("antenna 2 late, antenna 0 clipped %d times: dropped %s", len(clips), f"{dropped:04b}")
    assert dropped == 0b0101, "antenna 0 and antenna 2 not both dropped"
    crossing = crossing_vector(bench.samples, 0, limit)
    late = next(s["time_index"] for s in bench.samples if s["antenna"] == 2 and s["substituted"])
    assert drop_time(dut, 0) == crossing, f"clip drop vector {drop_time(dut, 0)}, crossing in {crossing}"
    assert drop_time(dut, 2) == late, f"late drop vector {drop_time(dut, 2)}, first zero in {late}"
    assert dut.drop_whole_o.value.to_unsigned() == 0, "a drop inside the burst marked whole"

    # A new burst starts while this one is active: antenna 2 stays dropped, antenna 0 does not
    await pulse_start(dut)
    await ClockCycles(dut.clk_i, 8)
    dropped = dut.ant_dropped_o.value.to_unsigned()
    dut._log.info("after burst_start_i: dropped %s", f"{dropped:04b}")
    assert dropped == 0b0100, "the new burst inherited the clip drop or lost the late antenna"
    assert dut.drop_whole_o.value.to_unsigned() == 0b0100, "the late antenna not dropped for the whole burst"
    assert drop_time(dut, 2) == late, "the late antenna lost its first substituted vector"
    await bench.wait_sent(antennas=(0, 1, 3))
    dut.burst_active_i.value = 0
    await ClockCycles(dut.clk_i, 4)
    compare_with_reference(dut, recorder, JoinRef(0b1111, stall_timeout=50, clip_limit=limit,
                                                  period_vectors=PERIOD_VECTORS), clipped=clipped)
    dut._log.info("clip and late drops match the reference clock for clock")


@cocotb.test()
async def stall_timeout_maximum(dut):
    """STALL_TIMEOUT 65535: the stall flag rises exactly then, and no source is ever held off."""
    timeout = 65535
    bench, recorder = await start_recorded(dut, stall_timeout=timeout)
    for source in bench.sources:
        source.set_pause_generator(paced_offsets())
    count = 16800
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(300 if a == 1 else count)])
    dut._log.info("antenna 1 stops after 300 samples, the others run %d samples", count)
    await bench.wait_sent(antennas=(0, 2, 3), quiet=8, extra=40)
    _, stalled, dropped, late = JoinRef(0b1111, stall_timeout=timeout).run(
        recorder.accepts, recorder.clock, lambda n: bool(recorder.burst[n]))
    late_at = next(n for n, level in enumerate(late) if level)
    want = next(n for n, level in enumerate(stalled) if level)
    seen = next(n for n, level in enumerate(recorder.stalled) if level)
    dropped_at = next(n for n, level in enumerate(recorder.dropped) if level)
    dut._log.info("antenna 1 late in clock %d, dropped in clock %d, stalled in clock %d (reference %d)",
                  late_at, dropped_at, seen, want)
    assert seen == want == late_at + timeout + 1, "stall flag not at the timeout"
    assert dropped_at == late_at + 1, "drop not at once"
    assert recorder.refused == [0] * ANTENNAS, f"sources held off: {recorder.refused}"


@cocotb.test()
async def skew_at_the_bound(dut):
    """A stream 4 clocks behind the others stays joined; one clock more makes it late."""
    bench, recorder = await start_recorded(dut, stall_timeout=0)
    offsets = (0, 4, 0, 0)
    for a, source in enumerate(bench.sources):
        holds = [(250, 1)] if a == 1 else []
        source.set_pause_generator(paced_offsets(offset=offsets[a], holds=holds))
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(400)])
    await bench.wait_sent(antennas=(0, 2, 3))
    got = compare_with_reference(dut, recorder, JoinRef(0b1111))
    late_from = next(t for n, a, index, t, _ in got if a == 1 and index is None)
    dut._log.info("antenna 1 four clocks behind: joined up to vector %d, late after its one-clock hold", late_from - 1)
    assert late_from == 250, f"antenna 1 late from vector {late_from}"


def healthy_pairs(got, antennas):
    """Indices per time index of the given antennas."""
    table = {}
    for _, a, index, t, _ in got:
        if a in antennas:
            table.setdefault(t, {})[a] = index
    return table


@cocotb.test()
async def realign_leaves_healthy_untouched(dut):
    """Antenna 3 comes back between bursts: the skewed healthy antennas lose nothing and stay paired."""
    bench, recorder = await start_recorded(dut, stall_timeout=30)
    for a, source in enumerate(bench.sources):
        holds = [(100, 200)] if a == 3 else []
        source.set_pause_generator(paced_offsets(offset=0 if a == 1 else 1, holds=holds))

    # Burst: antenna 3 is away for 200 clocks and its ADC loses those 50 samples
    sent = [list(range(400)) for _ in range(ANTENNAS)]
    sent[3] = list(range(100)) + list(range(150, 400))
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in sent[a]])
    await bench.wait_sent()
    assert dut.ant_late_o.value.to_unsigned() == 0b1000, "antenna 3 not late after its gap"

    # Idle: every antenna delivers, so antenna 3 is joined again on the same instant
    dut.burst_active_i.value = 0
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(400, 700)])
        sent[a] += list(range(400, 700))
    await bench.wait_sent()
    assert dut.ant_late_o.value.to_unsigned() == 0, "antenna 3 not joined again"

    # Next burst on all four
    dut.burst_active_i.value = 1
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(700, 900)])
        sent[a] += list(range(700, 900))
    await bench.wait_sent()
    assert dut.ant_dropped_o.value.to_unsigned() == 0, "antenna 3 dropped in the next burst"
    got = compare_with_reference(dut, recorder, JoinRef(0b1111, stall_timeout=30), sent=sent)

    # The healthy antennas deliver every sample once, always paired with each other
    table = healthy_pairs(got, (0, 1, 2, 3))
    for a in (0, 1, 2):
        indices = [table[t][a] for t in sorted(table)]
        assert indices == sent[a], f"antenna {a} lost or repeated samples"
    assert all(table[t][0] == table[t][1] == table[t][2] for t in table), "healthy antennas split"
    rejoined = [t for t in sorted(table) if table[t][3] is not None and table[t][0] >= 400]
    assert rejoined and all(table[t][3] == table[t][0] for t in rejoined), "antenna 3 joined on another instant"
    assert recorder.refused == [0] * ANTENNAS, f"sources held off: {recorder.refused}"
    dut._log.info("antenna 3 joined again at vector %d on the same instant, healthy antennas untouched",
                  rejoined[0])


@cocotb.test()
async def skewed_return_stays_late(dut):
    """An antenna that returns two clocks off stays late rather than joining one sample off."""
    bench, recorder = await start_recorded(dut, stall_timeout=30)
    for a, source in enumerate(bench.sources):
        source.set_pause_generator(paced_offsets(offset=2 if a == 2 else 0))
    sent = [list(range(300)) for _ in range(ANTENNAS)]
    sent[2] = list(range(100))
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in sent[a]])
    await bench.wait_sent(antennas=(0, 1, 3))
    assert dut.ant_late_o.value.to_unsigned() == 0b0100, "antenna 2 not late"

    # Antenna 2 returns with its samples two clocks after the others
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(300, 600)])
        sent[a] += list(range(300, 600))
    await bench.wait_sent()
    assert dut.ant_late_o.value.to_unsigned() == 0b0100, "antenna 2 joined two clocks off"
    got = compare_with_reference(dut, recorder, JoinRef(0b1111, stall_timeout=30), sent=sent)
    table = healthy_pairs(got, (0, 1, 3))
    for a in (0, 1, 3):
        assert [table[t][a] for t in sorted(table)] == sent[a], f"antenna {a} lost or repeated samples"
    dut._log.info("antenna 2 stays late two clocks off, the others lose nothing")


@cocotb.test()
async def fixed_skew_at_slow_rate(dut):
    """R = 8 with antenna 3 five clocks behind: it stays late, the others lose nothing."""
    bench, recorder = await start_recorded(dut, stall_timeout=0)
    for a, source in enumerate(bench.sources):
        source.set_pause_generator(paced_offsets(period=8, offset=5 if a == 3 else 0))
    for a in range(ANTENNAS):
        bench.send(a, [coded(k) for k in range(300)])
    await bench.wait_sent()
    got = compare_with_reference(dut, recorder, JoinRef(0b1111))
    table = healthy_pairs(got, (0, 1, 2, 3))
    for a in (0, 1, 2):
        assert [table[t][a] for t in sorted(table)] == list(range(300)), f"antenna {a} lost samples"
    assert all(table[t][3] is None for t in table), "antenna 3 joined although five clocks behind"
    assert recorder.refused == [0] * ANTENNAS, f"sources held off: {recorder.refused}"
    dut._log.info("antenna 3 late throughout, %d vectors of the others whole", len(table))
