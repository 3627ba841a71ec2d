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


def place_update(schedule, rng, low, high, upd):
    """Put an update on a free cycle in [low, high]; return False when every cycle is taken."""
    cycles = [c for c in range(max(0, low), high + 1) if "upd" not in schedule[c]]
    if not cycles:
        return False
    schedule[rng.choice(cycles)]["upd"] = upd
    return True


def legal_updates(schedule, rng, frames, starts):
    """Updates that keep the landing rule: each one arrives after the data frame two symbols
    before its own has started and before its own frame starts, at least two symbols apart.
    Some name a symbol past the burst's end, and some a burst that is not loaded."""
    bursts = {}
    for index, (desc, _) in enumerate(frames):
        bursts.setdefault((desc["replay"], desc["burst_id"]), []).append((desc, starts[index]))
    placed = 0
    for (replay, burst_id), members in bursts.items():
        load_cycle = members[0][1]
        data = {desc["symbol"]: cycle for desc, cycle in members if desc["kind"] == KIND_DATA}
        last_chosen = -2
        for symbol in sorted(data):
            if symbol < 3 or symbol - last_chosen < 2 or rng.random() < 0.4:
                continue
            low = data.get(symbol - 2, load_cycle) + 1 if symbol >= 2 else load_cycle
            upd = dict(replay=replay, burst_id=burst_id, symbol=symbol, delta=rng.randint(-(1 << 20), 1 << 20))
            if place_update(schedule, rng, low, data[symbol] - 1, upd):
                last_chosen = symbol
                placed += 1
        last_cycle = members[-1][1]
        beyond = dict(replay=replay, burst_id=burst_id, symbol=max(data) + 2, delta=rng.randint(1, 1 << 20))
        placed += place_update(schedule, rng, last_cycle + 1, last_cycle + 6, beyond)
        stray = dict(replay=replay, burst_id=burst_id ^ 0x40, symbol=max(data), delta=77777)
        placed += place_update(schedule, rng, load_cycle, data[min(data)] - 1, stray)
    return placed


@cocotb.test()
async def random_frames(dut):
    """Live and replay bursts with updates that wait for their symbol, bit-exact against the reference."""
    rng = random.Random(11)
    bench = Bench(dut)
    await bench.start()
    frames = []
    bursts = [
        random_burst(rng, 0, 5, 0xFFFF00, 40, 9, 0b1111),
        random_burst(rng, 1, 5, 0xFFFF00, 40, 7, 0b1111),
        random_burst(rng, 0, 6, 1000, 24, 8, 0b0101),
        random_burst(rng, 0, 7, 5000, 20, 7, 0b0001),
    ]
    vectors = {0b1111: 16, 0b0101: 8, 0b0001: 12}
    order = [(0, 0), (0, 1), (1, 0), (0, 2), (1, 1), (0, 3), (1, 2), (0, 4), (1, 3), (0, 5)]
    order += [(1, 4), (0, 6), (1, 5), (0, 7), (1, 6), (0, 8)]
    order += [(2, m) for m in range(8)] + [(3, m) for m in range(7)]
    for b, m in order:
        desc = bursts[b][m]
        frames.append((desc, make_frame(rng, desc, vectors[desc["ant_use"]])))
    schedule, starts = build_schedule(frames, [], lambda: rng.choice([0, 0, 1, 3]))
    schedule += [{} for _ in range(8)]
    placed = legal_updates(schedule, rng, frames, starts)
    dut._log.info("driving %d frames and %d updates", len(frames), placed)
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)
    first_in = [i for i, step in enumerate(schedule) if "desc" in step]
    first_out = [beat["cycle"] for beat in bench.outputs if beat["first"]]
    assert [o - i for i, o in zip(first_in, first_out)] == [LATENCY] * len(first_in), "latency differs"
    dut._log.info("latency %d clocks on every frame", LATENCY)


def frame_words(outputs):
    """Frequency word of every output frame, in order."""
    return [beat["desc"]["freq"] for beat in outputs if beat["first"]]


@cocotb.test()
async def landing_symbol(dut):
    """Updates land exactly on their data symbol in both contexts, and one past the end is dropped."""
    rng = random.Random(23)
    bench = Bench(dut)
    await bench.start()
    live = random_burst(rng, 0, 9, 100, 24, 10, 0b0001)
    replay = random_burst(rng, 1, 9, 100, 24, 7, 0b0001)
    follow = random_burst(rng, 0, 10, 900, 24, 26, 0b0001)
    order = []
    for m in range(10):
        order.append(live[m])
        if m < 7:
            order.append(replay[m])
    order += follow
    frames = [(desc, make_frame(rng, desc, 16)) for desc in order]
    schedule, starts = build_schedule(frames, [], lambda: 1)
    start_of = {(d["replay"], d["burst_id"], d["kind"], d["symbol"]): starts[i] for i, (d, _) in enumerate(frames)}
    live_deltas = {3: 50_000, 5: -70_000}
    replay_deltas = {3: 90_000}
    follow_deltas = {4: 33_333}
    # Live symbol 3 sent during CES2, symbol 5 one clock before data frame 3 starts, so two wait
    schedule[start_of[(0, 9, KIND_CES2, 0)] + 3]["upd"] = dict(replay=0, burst_id=9, symbol=3, delta=live_deltas[3])
    schedule[start_of[(0, 9, KIND_DATA, 3)] - 1]["upd"] = dict(replay=0, burst_id=9, symbol=5, delta=live_deltas[5])
    # Replay symbol 3 sent at the replay CES1, beside a live update of the same burst id
    schedule[start_of[(1, 9, KIND_CES1, 0)]]["upd"] = dict(replay=1, burst_id=9, symbol=3, delta=replay_deltas[3])
    # Symbol 1 can only be 1025 wrapped, so it is ignored and never counts as overtaken
    schedule[start_of[(0, 9, KIND_DATA, 0)] + 4]["upd"] = dict(replay=0, burst_id=9, symbol=1, delta=4_000_000)
    # Live symbol 20 never comes for burst 9, and burst 10 reaches symbol 20 without it
    schedule[start_of[(0, 9, KIND_DATA, 7)] + 2]["upd"] = dict(replay=0, burst_id=9, symbol=20, delta=1_000_000)
    # An update for the new burst in the clock of its CES1 is taken after the load
    schedule[start_of[(0, 10, KIND_CES1, 0)]]["upd"] = dict(replay=0, burst_id=10, symbol=4, delta=follow_deltas[4])
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)

    # Compare every descriptor word with the landing rule directly
    words = frame_words(bench.outputs)
    for index, (desc, _) in enumerate(frames):
        deltas = {(0, 9): live_deltas, (1, 9): replay_deltas, (0, 10): follow_deltas}[(desc["replay"], desc["burst_id"])]
        want = desc["freq"]
        if desc["kind"] == KIND_DATA:
            want += sum(delta for symbol, delta in deltas.items() if desc["symbol"] >= symbol)
        assert words[index] == want, f"frame {index} ({desc['replay']}, {desc['kind']}, {desc['symbol']}): word {words[index]} vs {want}"
    dut._log.info("%d frames carry the word of the landing rule", len(frames))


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
        desc = dict(replay=0, burst_id=3, kind=kind, symbol=max(0, m - 2), ant_use=0b0011, freq=wrong,
                    first_time=start + m * (n + cp) + cp)
        frames.append((desc, make_frame(rng, desc, n, samples=tone)))
    schedule, starts = build_schedule(frames, [], lambda: 2)
    update_cycle = starts[2] + 5
    schedule[update_cycle]["upd"] = dict(replay=0, burst_id=3, symbol=3, delta=true_freq - wrong)
    dut._log.info("update sent in frame 2 lands at frame 5 (first_time %d)", frames[5][0]["first_time"])
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)

    # Walk the output phase in time order and compare with the continuous ideal
    per_frame = 2 * n
    tolerance = 0.01
    t_update = frames[5][0]["first_time"]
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
    descs = random_burst(rng, 0, 2, 900, 40, 6, 0b0011)
    frames = [(desc, make_frame(rng, desc, 16)) for desc in descs]
    schedule, _ = build_schedule(frames, [], lambda: 2)
    schedule[0]["upd"] = dict(replay=0, burst_id=1, symbol=3, delta=12345)
    schedule[30]["upd"] = dict(replay=0, burst_id=2, symbol=3, delta=-4000)
    dut._log.info("reset at cycle %d inside a frame, restarting with a new burst", cut)
    await bench.run(schedule)
    check(bench.outputs, expected_from(schedule), dut._log)
