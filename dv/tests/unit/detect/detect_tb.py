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


def config(fft_log2, mask, threshold, plateau):
    return dict(fft_log2=fft_log2, cp_len=(1 << fft_log2) // 16, sample_period=4, ant_mask=mask,
                acq_window=8, det_threshold=threshold, det_plateau=plateau)


async def start(dut, slot_config, n_act, restart_at=0xFFFFFFFF):
    dut.rst_ni.value = 0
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
            found.append(CANDIDATE.unpack(dut.cand_o.value.to_unsigned()))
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
