"""Detector runs on recorded stimulus: coarse-start error and false alarms."""

import json
import os

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import Event, FallingEdge, ReadOnly, RisingEdge, Timer

from hm_struct import CANDIDATE, pack_slots

CLOCK_NS = 10
TIME_MOD = 1 << 24
DECISION_CLOCKS = 27


def config(fft_log2, mask, threshold, plateau):
    return dict(fft_log2=fft_log2, cp_len=(1 << fft_log2) // 16, sample_period=4, ant_mask=mask,
                acq_window=8, det_threshold=threshold, det_plateau=plateau)


async def start(dut, slot_config, n_act, restart_at=0xFFFFFFFF):
    dut.rst_ni.value = 0
    dut.bench_rst_ni.value = 0
    dut.clk_i.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk_i, CLOCK_NS, unit="ns").start())
    dut.cfg_slots_i.value = pack_slots([slot_config] * 4)
    dut.active_slot_i.value = 0
    dut.det_restart_i.value = 0
    dut.play_i.value = 0
    dut.n_act_i.value = n_act
    dut.restart_at_i.value = restart_at
    dut.rst_ni.value = 0
    for _ in range(3):
        await FallingEdge(dut.clk_i)
    dut.rst_ni.value = 1
    dut.bench_rst_ni.value = 1
    await FallingEdge(dut.clk_i)
    dut.play_i.value = 1


async def collect(dut, total, stop_after=None):
    """Record every candidate until the stimulus has played out or enough were seen."""
    found = []
    enough = Event()

    async def watch():
        while True:
            await RisingEdge(dut.cand_valid_o)
            await ReadOnly()
            found.append(dict(CANDIDATE.unpack(dut.cand_o.value.to_unsigned()),
                              position=dut.position_o.value.to_unsigned()))
            if len(found) % 100 == 0:
                dut._log.info("%d of %d bursts raised a candidate so far", len(found), total)
            if stop_after is not None and len(found) >= stop_after:
                enough.set()

    async def played_out():
        await RisingEdge(dut.done_o)
        enough.set()

    watcher = cocotb.start_soon(watch())
    cocotb.start_soon(played_out())
    await enough.wait()
    for _ in range(200):
        await RisingEdge(dut.clk_i)
    watcher.cancel()
    return found


def match(found, starts, n):
    """Signed coarse-start error per burst, None when no candidate is near."""
    errors = [None] * len(starts)
    extra = 0
    for cand in found:
        best = None
        for index, start in enumerate(starts):
            error = (cand["coarse_start"] - start + TIME_MOD // 2) % TIME_MOD - TIME_MOD // 2
            if abs(error) < n // 4 and (best is None or abs(error) < abs(best[1])):
                best = (index, error)
        if best is None or errors[best[0]] is not None:
            extra += 1
        else:
            errors[best[0]] = best[1]
    return errors, extra


@cocotb.test()
async def coarse_start_error(dut):
    """Bursts at 10 dB: histogram of the coarse-start error and its 99.9 % bound."""
    truth = json.loads(os.environ["HM_DETECT_TRUTH"])
    n, window = truth["n"], truth["acq_window"]
    await start(dut, config(truth["fft_log2"], truth["mask"], truth["threshold"], truth["plateau"]),
                truth["antennas"])
    dut._log.info("playing %d bursts, N = %d, %d antennas, %.0f dB", len(truth["starts"]), n,
                  truth["antennas"], truth["snr_db"])
    found = await collect(dut, len(truth["starts"]))
    errors, extra = match(found, truth["starts"], n)
    hit = np.array([e for e in errors if e is not None])
    missed = sum(e is None for e in errors)
    values, counts = np.unique(hit, return_counts=True)
    dut._log.info("error histogram (vectors: bursts) %s", dict(zip(values.tolist(), counts.tolist())))
    quantile = int(np.quantile(np.abs(hit), 0.999, method="higher")) if hit.size else None
    inside = {w: int(np.sum(np.abs(hit) <= w // 2 - 1)) for w in range(8, 17)}
    summary = dict(bursts=len(errors), detected=int(hit.size), missed=missed, extra=extra,
                   quantile_999=quantile, largest=int(np.abs(hit).max()), mean=float(hit.mean()),
                   inside_window=inside, false_alarms=int(dut.false_alarms_o.value.to_unsigned()))
    dut._log.info("summary %s", summary)
    with open(truth["summary"], "w") as handle:
        json.dump(summary, handle, indent=1)
    assert missed == 0, f"{missed} bursts raised no candidate"
    assert extra == 0, f"{extra} candidates matched no burst"
    for w, count in inside.items():
        assert count >= 0.999 * len(errors), f"only {count} of {len(errors)} within W = {w}"
    dut._log.info("every window from W = 8 to W = 16 holds at least 99.9 %% of the bursts")


@cocotb.test()
async def restart_blinds_window(dut):
    """A restart in the middle of a training block drops that burst, and the next one is found."""
    truth = json.loads(os.environ["HM_DETECT_TRUTH"])
    n = truth["n"]
    restart_vector = truth["starts"][1] + n
    await start(dut, config(truth["fft_log2"], truth["mask"], truth["threshold"], truth["plateau"]),
                truth["antennas"], restart_at=restart_vector * truth["antennas"])
    dut._log.info("restart at vector %d, inside the second copy of burst 1", restart_vector)
    found = await collect(dut, 4, stop_after=4)
    errors, extra = match(found, truth["starts"][:5], n)
    dut._log.info("errors of the first five bursts after a restart in burst 1: %s", errors[:5])
    assert errors[0] is not None, "burst 0 lost"
    assert errors[1] is None, "burst 1 found although its window was cut by the restart"
    assert all(e is not None for e in errors[2:5]), "a burst after the restart was lost"
    assert extra == 0, "candidate from a partial window"


async def wait_position(dut, position):
    """Return at the falling edge before the clock that takes sample `position`."""
    while True:
        await FallingEdge(dut.clk_i)
        if dut.position_o.value.to_unsigned() == position:
            return


@cocotb.test()
async def reset_mid_plateau(dut):
    """Reset during a plateau, release with a sample in the first clock, then restart mid-vector."""
    truth = json.loads(os.environ["HM_DETECT_TRUTH"])
    n, antennas = truth["n"], truth["antennas"]
    starts, constant = truth["starts"], truth["constant_start"]
    reset_vector = starts[1] + 2 * n - 8
    restart_vector = constant + 2 * n + 40
    await start(dut, config(truth["fft_log2"], truth["mask"], truth["threshold"], truth["plateau"]),
                antennas, restart_at=restart_vector * antennas - 2)

    # Record the sample taken at every clock and each change of armed_o
    taken = []
    armed_changes = []
    found = []
    in_reset = []

    async def monitor():
        previous = dut.position_o.value.to_unsigned()
        armed = 0
        while True:
            await RisingEdge(dut.clk_i)
            await ReadOnly()
            position = dut.position_o.value.to_unsigned()
            taken.append(previous if position != previous else None)
            previous = position
            if not dut.rst_ni.value:
                in_reset.append((int(dut.cand_valid_o.value), int(dut.armed_o.value),
                                 int(dut.false_alarm_o.value)))
                armed = 0
                continue
            now = int(dut.armed_o.value)
            if now != armed:
                armed_changes.append((len(taken) - 1, now))
                armed = now
            if dut.cand_valid_o.value:
                found.append(CANDIDATE.unpack(dut.cand_o.value.to_unsigned()))

    cocotb.start_soon(monitor())

    # Assert reset inside the plateau of burst 1, before its candidate can be raised
    await wait_position(dut, reset_vector * antennas)
    dut.rst_ni.value = 0
    dut._log.info("reset asserted at vector %d, apex of burst 1 at %d", reset_vector, starts[1] + 2 * n - 1)
    await wait_position(dut, constant * antennas)
    dut.rst_ni.value = 1
    dut._log.info("reset released, vector %d enters in the first clock after release", constant)

    await RisingEdge(dut.done_o)
    for _ in range(200):
        await RisingEdge(dut.clk_i)

    # Map each change of armed_o to the vector that decided it
    # Entry k of taken is the sample on the input in the clock that ends with edge k, and an output
    # registered at edge k is seen in the clock after it.
    def deciding_vector(clock):
        position = taken[clock + 1 - DECISION_CLOCKS]
        assert position is not None and position % antennas == antennas - 1, \
            f"armed_o changed {DECISION_CLOCKS} clocks after a sample that is not the last of a vector"
        return position // antennas

    changes = [(deciding_vector(clock), level) for clock, level in armed_changes]
    dut._log.info("armed_o changes (vector, level): %s", changes)
    after = [c for c in changes if c[0] >= constant]
    expected = [(constant + 2 * n - 1, 1), (restart_vector, 0), (restart_vector + n - 1, 1)]
    assert after[:3] == expected, f"armed_o changes {after[:3]}, expected {expected}"
    dut._log.info("window valid from the refill rule after release and from the N-th vector after the restart")

    assert all(c == 0 and f == 0 for c, _, f in in_reset), "candidate or false alarm during reset"
    assert all(a == 0 for _, a, _ in in_reset), "armed_o high during reset"
    errors, extra = match(found, starts, n)
    dut._log.info("candidates %s, coarse-start errors per burst %s", found, errors)
    assert errors[0] is not None and abs(errors[0]) <= 3, "burst 0 not found normally"
    assert errors[1] is None, "candidate from the plateau cut by reset"
    assert errors[2] is not None and abs(errors[2]) <= 3, "burst after release not found normally"
    assert extra == 0, "candidate that matches no burst"
    assert dut.false_alarms_o.value.to_unsigned() == 0, "false alarm around reset or restart"


@cocotb.test()
async def candidate_in_window(dut):
    """Every burst raises one candidate whose coarse start is within W/2 - 1 vectors of its start."""
    truth = json.loads(os.environ["HM_DETECT_TRUTH"])
    n, starts = truth["n"], truth["starts"]
    tolerance = truth["acq_window"] // 2 - 1
    await start(dut, config(truth["fft_log2"], truth["mask"], truth["threshold"], truth["plateau"]),
                truth["antennas"])
    level = "no noise" if truth["snr_db"] is None else f"{truth['snr_db']:.0f} dB"
    dut._log.info("playing %d bursts, N = %d, H = %d, %d antennas, %s, %d to %d vectors apart, W = %d",
                  len(starts), n, truth["half"], truth["antennas"], level, *truth["gaps"], truth["acq_window"])
    found = await collect(dut, len(starts))
    errors = []
    for cand in found:
        offsets = [(cand["coarse_start"] - s + TIME_MOD // 2) % TIME_MOD - TIME_MOD // 2 for s in starts]
        nearest = min(range(len(starts)), key=lambda i: abs(offsets[i]))
        errors.append((nearest, offsets[nearest]))
    dut._log.info("candidates as (burst, coarse-start error): %s", errors)
    assert all(abs(e) <= tolerance for _, e in errors), f"coarse start outside the window: {errors}"
    assert sorted(b for b, _ in errors) == list(range(len(starts))), f"not one candidate per burst: {errors}"
    # The vector whose last sample was on the input 27 clocks before the pulse raised the candidate
    antennas = truth["antennas"]
    seen = [((c["position"] - DECISION_CLOCKS + 1) // antennas - 1, c["coarse_start"], c["peak_metric"])
            for c in found]
    expected = [tuple(c) for c in truth["expected"]]
    assert seen == expected, f"candidates {seen}, model {expected}"
    assert dut.false_alarms_o.value.to_unsigned() == truth["alarms"], "false alarms differ from the model"
    dut._log.info("every coarse start within %d vectors, candidates equal to the model's", tolerance)


@cocotb.test()
async def tone_then_burst(dut):
    """A CW tone raises nothing and releases the detector, so the burst after it is found."""
    truth = json.loads(os.environ["HM_DETECT_TRUTH"])
    n, antennas, burst = truth["n"], truth["antennas"], truth["burst_start"]
    await start(dut, config(truth["fft_log2"], truth["mask"], truth["threshold"], truth["plateau"]), antennas)
    dut._log.info("tone on vectors %d to %d, burst at %d, N = %d, %d antennas, %.0f dB", truth["tone_start"],
                  truth["tone_end"] - 1, burst, n, antennas, truth["snr_db"])
    found = await collect(dut, 1)

    # Name each candidate by the vector that raised it, 27 clocks before the pulse
    seen = [((c["position"] - DECISION_CLOCKS + 1) // antennas - 1, c["coarse_start"], c["peak_metric"])
            for c in found]
    errors = [(c["coarse_start"] - burst + TIME_MOD // 2) % TIME_MOD - TIME_MOD // 2 for c in found]
    dut._log.info("candidates as (vector, coarse start, peak metric): %s, errors to the burst %s", seen, errors)
    assert all(vector >= burst for vector, _, _ in seen), f"candidate raised by the tone: {seen}"
    assert len(found) == 1, f"{len(found)} candidates for one burst: {seen}"
    assert abs(errors[0]) <= 7, f"coarse start {errors[0]} vectors from the burst start"

    # Compare with the detector model
    expected = [tuple(c) for c in truth["expected"]]
    assert seen == expected, f"candidates {seen}, model {expected}"
    assert dut.false_alarms_o.value.to_unsigned() == truth["alarms"], "false alarms differ from the model"
    dut._log.info("no candidate from the tone, the burst found within 7 vectors, as the model")
