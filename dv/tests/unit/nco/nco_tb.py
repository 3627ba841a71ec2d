"""Directed tests of hm_nco against the derotator reference."""

import cmath
import math
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

from hm_struct import BEAT, DESC, KIND_CES1, KIND_CES2, KIND_DATA, ROT, UPDATE
from nco_ref import LATENCY, NcoModel

CLOCK_NS = 10


def antennas_of(mask):
    return [a for a in range(4) if mask >> a & 1]


def make_frame(rng, desc, vectors, samples=None):
    """Beats of one frame in time order, antennas of a vector consecutive."""
    beats = []
    antennas = antennas_of(desc["ant_use"])
    for v in range(vectors):
        for a in antennas:
            if samples is None:
                re, im = rng.randint(-2048, 2047), rng.randint(-2048, 2047)
            else:
                re, im = samples(desc["first_time"] + v, a)
            beats.append(dict(first=int(not beats), last=0, antenna=a, re=re, im=im))
    beats[-1]["last"] = 1
    return beats


class Bench:
    """Drives one schedule cycle by cycle and records every output beat."""

    def __init__(self, dut):
        self.dut = dut
        self.outputs = []
        self.cycle = 0

    async def start(self):
        self.dut.rst_ni.value = 0
        self.dut.clk_i.value = 0
        self.idle()
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(self.dut.clk_i, CLOCK_NS, unit="ns").start())
        for _ in range(3):
            await FallingEdge(self.dut.clk_i)
        self.dut.rst_ni.value = 1

    def idle(self):
        self.dut.beat_valid_i.value = 0
        self.dut.desc_valid_i.value = 0
        self.dut.upd_valid_i.value = 0
        self.dut.beat_i.value = 0
        self.dut.desc_i.value = 0
        self.dut.upd_i.value = 0

    def sample(self):
        dut = self.dut
        if int(dut.rot_valid_o.value):
            beat = ROT.unpack(dut.rot_o.value.to_unsigned())
            beat["cycle"] = self.cycle
            if int(dut.desc_valid_o.value):
                beat["desc"] = DESC.unpack(dut.desc_o.value.to_unsigned())
            self.outputs.append(beat)
        else:
            assert not int(dut.desc_valid_o.value), "descriptor without a beat"

    async def run(self, schedule, drain=LATENCY + 4):
        """schedule: list of per-cycle dicts with optional beat, desc and upd."""
        for step in schedule + [{}] * drain:
            await FallingEdge(self.dut.clk_i)
            self.sample()
            self.cycle += 1
            self.idle()
            if "beat" in step:
                self.dut.beat_valid_i.value = 1
                self.dut.beat_i.value = BEAT.pack(**step["beat"])
            if "desc" in step:
                self.dut.desc_valid_i.value = 1
                self.dut.desc_i.value = DESC.pack(**step["desc"])
            if "upd" in step:
                self.dut.upd_valid_i.value = 1
                self.dut.upd_i.value = UPDATE.pack(**step["upd"])


def build_schedule(frames, updates, gap_rng):
    """Lay frames out back to back with random gaps and place updates at given cycles."""
    schedule = []
    starts = []
    for desc, beats in frames:
        schedule += [{} for _ in range(gap_rng())]
        starts.append(len(schedule))
        for index, beat in enumerate(beats):
            step = {"beat": beat}
            if index == 0:
                step["desc"] = desc
            schedule.append(step)
    for cycle, upd in updates:
        while len(schedule) <= cycle:
            schedule.append({})
        schedule[cycle]["upd"] = upd
    return schedule, starts


def expected_from(schedule):
    """Run the reference over the schedule in cycle order."""
    model = NcoModel()
    expected = []
    frame = None
    for step in schedule:
        if "desc" in step:
            frame = (model.start(step["desc"]), [])
        if "beat" in step:
            frame[1].append(step["beat"])
            if step["beat"]["last"]:
                beats, freq = model.frame(*frame)
                beats[0]["freq"] = freq
                expected += beats
                frame = None
        if "upd" in step:
            model.update(step["upd"])
    return expected


def check(outputs, expected, log):
    assert len(outputs) == len(expected), f"{len(outputs)} beats out, {len(expected)} expected"
    for index, (got, want) in enumerate(zip(outputs, expected)):
        for field in ("first", "last", "antenna", "re", "im"):
            assert got[field] == want[field], f"beat {index} field {field}: {got} vs {want}"
        if want["first"]:
            assert "desc" in got, f"beat {index} lacks its descriptor"
            assert got["desc"]["freq"] == want["freq"], f"beat {index} freq {got['desc']['freq']} vs {want['freq']}"
    log.info("%d beats bit-exact", len(outputs))


def random_burst(rng, replay, burst_id, first_time, period, symbols, mask):
    """Descriptors of CES1, CES2 and data frames of one burst."""
    freq = rng.randint(-(1 << 29), (1 << 29))
    descs = []
    for m in range(symbols):
        kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
        descs.append(
            dict(replay=replay, burst_id=burst_id, kind=kind, symbol=max(0, m - 2), ant_use=mask,
                 first_time=(first_time + m * period) % (1 << 24), freq=freq, emit=1)
        )
    return descs


@cocotb.test()
async def random_frames(dut):
    """Live and replay bursts with updates at random cycles, bit-exact against the reference."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    frames = []
    bursts = [
        random_burst(rng, 0, 5, 0xFFFF00, 40, 6, 0b1111),
        random_burst(rng, 1, 5, 0xFFFF00, 40, 4, 0b1111),
        random_burst(rng, 0, 6, 1000, 24, 6, 0b0101),
        random_burst(rng, 0, 7, 5000, 20, 5, 0b0001),
    ]
    vectors = {0b1111: 16, 0b0101: 8, 0b0001: 12}
    order = [(0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (0, 3), (1, 2), (0, 4), (1, 3), (0, 5)]
    order += [(2, m) for m in range(6)] + [(3, m) for m in range(5)]
    for b, m in order:
        desc = bursts[b][m]
        frames.append((desc, make_frame(rng, desc, vectors[desc["ant_use"]])))
    schedule, starts = build_schedule(frames, [], lambda: rng.choice([0, 0, 1, 3]))
    updates = []
    for start in starts[1:]:
        for offset in (-5, -1, 0, 7):
            if rng.random() < 0.5 and start + offset >= 0:
                replay = rng.randint(0, 1)
                burst_id = rng.choice([5, 5, 6, 7, 9])
                updates.append((start + offset, dict(replay=replay, burst_id=burst_id,
                                                     delta=rng.randint(-(1 << 20), 1 << 20))))
    for cycle, upd in updates:
        while len(schedule) <= cycle:
            schedule.append({})
        schedule[cycle]["upd"] = upd
    dut._log.info("driving %d frames and %d updates", len(frames), len(updates))
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)
    first_in = [i for i, step in enumerate(schedule) if "desc" in step]
    first_out = [beat["cycle"] for beat in bench.outputs if beat["first"]]
    assert [o - i for i, o in zip(first_in, first_out)] == [LATENCY] * len(first_in), "latency differs"
    dut._log.info("latency %d clocks on every frame", LATENCY)


@cocotb.test()
async def tone_continuity(dut):
    """A tone derotated with a wrong word, then corrected: the output phase has no jump."""
    rng = random.Random(3)
    bench = Bench(dut)
    await bench.start()
    n, cp, amplitude = 32, 8, 1500.0
    true_freq = 123_456_789
    wrong = true_freq - 9_000_000
    theta0 = 0.7

    def tone(t, a):
        angle = theta0 + 2 * math.pi * true_freq * t / 2**32
        return int(round(amplitude * math.cos(angle))), int(round(amplitude * math.sin(angle)))

    start = 77
    frames = []
    for m in range(8):
        kind = KIND_CES1 if m == 0 else KIND_CES2 if m == 1 else KIND_DATA
        desc = dict(replay=0, burst_id=3, kind=kind, ant_use=0b0011, freq=wrong,
                    first_time=start + m * (n + cp) + cp)
        frames.append((desc, make_frame(rng, desc, n, samples=tone)))
    schedule, starts = build_schedule(frames, [], lambda: 2)
    update_cycle = starts[4] - 10
    schedule[update_cycle]["upd"] = dict(replay=0, burst_id=3, delta=true_freq - wrong)
    dut._log.info("update lands at frame 4 (first_time %d)", frames[4][0]["first_time"])
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)

    # Walk the output phase in time order and compare with the continuous ideal
    per_frame = 2 * n
    tolerance = 0.01
    t_update = frames[4][0]["first_time"]
    t_ces1 = frames[0][0]["first_time"]
    for m, (desc, _) in enumerate(frames):
        beats = bench.outputs[m * per_frame:(m + 1) * per_frame:2]
        for v, beat in enumerate(beats):
            t = desc["first_time"] + v
            nco = wrong * (min(t, t_update) - t_ces1) + true_freq * max(0, t - t_update)
            ideal = theta0 + 2 * math.pi * (true_freq * (t - t_ces1) - nco) / 2**32 + 2 * math.pi * true_freq * t_ces1 / 2**32
            got = cmath.phase(complex(beat["re"], beat["im"]))
            error = (got - ideal + math.pi) % (2 * math.pi) - math.pi
            assert abs(error) < tolerance, f"frame {m} vector {v}: phase error {error:.4f} rad"
    dut._log.info("output phase follows the continuous ideal within %.3f rad across the update", tolerance)


@cocotb.test()
async def reset_mid_frame(dut):
    """Reset in the middle of a frame empties the pipeline, and the next burst starts clean."""
    rng = random.Random(5)
    bench = Bench(dut)
    await bench.start()
    descs = random_burst(rng, 0, 1, 300, 40, 3, 0b1111)
    frames = [(desc, make_frame(rng, desc, 16)) for desc in descs]
    schedule, _ = build_schedule(frames, [], lambda: 1)
    cut = len(schedule) - 20
    await bench.run(schedule[:cut], drain=0)
    bench.idle()
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
        assert not int(dut.rot_valid_o.value), "beat out during reset"
    dut.rst_ni.value = 1
    bench.outputs = []
    descs = random_burst(rng, 0, 2, 900, 40, 3, 0b0011)
    frames = [(desc, make_frame(rng, desc, 16)) for desc in descs]
    schedule, _ = build_schedule(frames, [], lambda: 2)
    schedule[0]["upd"] = dict(replay=0, burst_id=1, delta=12345)
    schedule[30]["upd"] = dict(replay=0, burst_id=2, delta=-4000)
    dut._log.info("reset at cycle %d inside a frame, restarting with a new burst", cut)
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)
