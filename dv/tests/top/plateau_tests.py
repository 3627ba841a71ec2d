"""Top-level tests of the detector plateau rule."""

import os

import cocotb
from cocotb.triggers import ClockCycles

import hm_regs
import latency_tests as latency
from hm_env import ExpectedBurst, Testbench
from hm_model import airif, channel, stimulus

BUILD = int(os.environ.get("HM_BUILD", "0"))
SYMBOLS = int(os.environ.get("HM_LATENCY_SYMBOLS", "8"))
SNR_DB = 30.0

# Reset values of the detector fields
RESET_PLATEAU = 16
RESET_THRESHOLD = 0x4000
REASON_PLATEAU = hm_regs.REASONS["PLATEAU"]
IRQ_COMMIT_REJECTED = 1 << 1

# F_b of the PLATEAU rule by the top four bits of det_threshold; bins 13 to 15 take no plateau
PLATEAU_TABLE = (848, 760, 684, 614, 547, 481, 416, 351, 286, 220, 153, 85, 15)


def largest_plateau(fft_log2, threshold):
    """Largest det_plateau with 4096 det_plateau <= (F_b << fft_log2) + 17408, None when the bin has no entry."""
    bin_index = threshold >> 12
    if bin_index >= len(PLATEAU_TABLE):
        return None
    return min(((PLATEAU_TABLE[bin_index] << fft_log2) + 17408) // 4096, 255)


async def bench(dut, seed):
    tb = Testbench(dut, build=BUILD, seed=seed)
    await tb.start()
    probe = latency.Probe(dut, tb.num_antennas)
    cocotb.start_soon(probe.run())
    return tb, probe


async def send_burst(tb, probe, cfg, burst_id, epsilon):
    """Send one full-load burst, wait for its records and return the latency of every data symbol."""
    n_fft, cp = airif.fft_size(cfg), cfg["cp_len"]
    lead = 2 * n_fft + 600
    stream = stimulus.burst_stream([cfg], [channel.Scenario(epsilon=epsilon, snr_db=SNR_DB)], tb.num_antennas, tb.rng, lead=lead)
    start = tb.stream.vectors + stream.bursts[0].start
    tb.scoreboard.expect(ExpectedBurst(cfg, stream.bursts[0].burst))
    tb.log.info("burst %d: tag 0x%02x N=%d CP=%d det_plateau %d det_threshold 0x%04x at vector %d", burst_id, cfg["tag"], n_fft, cp,
                cfg["det_plateau"], cfg["det_threshold"], start)
    before = len(tb.decoder.records)
    tb.send(stream.re, stream.im)
    await tb.drain_inputs()
    period = (n_fft + cp) * cfg["sample_period"]
    await tb.wait_records(before + cfg["num_symbols"], 4 * period * (cfg["num_symbols"] + 8) + 20_000)
    await ClockCycles(tb.dut.clk, 10)
    tb.assert_clean()

    # Measure from the last training sample to the CES1 request, and every symbol to its last LLR
    training_end = probe.vector_clock[start + 2 * n_fft - 1]
    ces1 = probe.after("request", training_end)
    deadline = 3 * n_fft + 20 * cp - len(airif.data_subcarriers(cfg)) + latency.ACQ_MARGIN
    latencies = []
    for d in range(cfg["num_symbols"]):
        last_sample = probe.vector_clock[start + 2 * n_fft + (d + 3) * (n_fft + cp) - 1]
        latencies.append(probe.record_end[(burst_id, d)] - last_sample)
    tb.log.info("burst %d: CES1 request %s clocks after the last training sample (A_max %d), latencies %s, bound %d", burst_id,
                None if ces1 is None else ces1 - training_end, deadline, latencies, 2 * period + latency.LATENCY_MARGIN)
    return latencies


def check_latencies(latencies, cfg, label):
    period = (airif.fft_size(cfg) + cfg["cp_len"]) * cfg["sample_period"]
    bound = 2 * period + latency.LATENCY_MARGIN
    late = [(d, clocks) for d, clocks in enumerate(latencies) if clocks > bound]
    assert not late, f"{label}: symbols (index, clocks) over the bound {bound}: {late}"


async def read_detector_fields(tb):
    acq = await hm_regs.read(tb, "CFG_ACQ")
    det = await hm_regs.read(tb, "CFG_DET")
    return {"acq_window": hm_regs.field(acq, 0, 5), "det_plateau": hm_regs.field(acq, 8, 8), "det_threshold": hm_regs.field(det, 0, 16)}


@cocotb.test()
async def reset_detector_latency(dut):
    """Detector fields at their reset values, N = 128, CP = 8, four antennas at R = 4: every data symbol within 2(N + CP)R + 600."""
    tb, probe = await bench(dut, seed=71)

    # Keep the detector fields as reset left them, and change only the geometry
    fields = await read_detector_fields(tb)
    tb.log.info("detector fields after rst_n: %s", fields)
    cfg = latency.widest_config(7, 8, SYMBOLS)
    cfg.update(fields, tag=0x70)
    assert await hm_regs.configure(tb, cfg) == 0, "the set with the reset detector fields was rejected"
    latencies = await send_burst(tb, probe, cfg, 0, 11.3)
    assert tb.scoreboard.model_checked == SYMBOLS, f"{tb.scoreboard.model_checked} of {SYMBOLS} records compared with the model"
    assert (fields["det_plateau"], fields["det_threshold"]) == (RESET_PLATEAU, RESET_THRESHOLD), \
        f"det_plateau {fields['det_plateau']} and det_threshold 0x{fields['det_threshold']:04x} after rst_n"
    check_latencies(latencies, cfg, "reset detector fields")


async def reject(tb, cfg, rejects, slot):
    """Commit `cfg`, expect reason 19 with its status, interrupt and counter, and clear the interrupt."""
    reason = await hm_regs.configure(tb, cfg)
    status = await hm_regs.read(tb, "STATUS")
    irq = await hm_regs.read(tb, "IRQ_STATUS")
    count = await hm_regs.read(tb, "CNT_REJECTS")
    tb.log.info("det_threshold 0x%04x det_plateau %d: reason %d, STATUS 0x%08x, IRQ_STATUS 0x%03x, CNT_REJECTS %d",
                cfg["det_threshold"], cfg["det_plateau"], reason, status, irq, count)
    label = f"det_threshold 0x{cfg['det_threshold']:04x} det_plateau {cfg['det_plateau']}"
    assert reason == REASON_PLATEAU, f"{label} gave reason {reason}, expected {REASON_PLATEAU}"
    assert hm_regs.field(status, 2, 2) == hm_regs.RESULT_REJECTED, f"{label}: STATUS.RESULT {hm_regs.field(status, 2, 2)}"
    assert hm_regs.field(status, 12, 2) == slot, f"{label}: active slot moved from {slot} to {hm_regs.field(status, 12, 2)}"
    assert irq & IRQ_COMMIT_REJECTED, f"{label}: COMMIT_REJECTED not set, IRQ_STATUS 0x{irq:03x}"
    assert count == rejects, f"{label}: CNT_REJECTS {count}, expected {rejects}"
    await hm_regs.write(tb, "IRQ_STATUS", irq)


@cocotb.test()
async def plateau_commit_rule(dut):
    """One above the PLATEAU limit at N = 128 is rejected and the active set stays; the limit is taken and meets the bound."""
    tb, probe = await bench(dut, seed=72)
    base = latency.widest_config(7, 8, SYMBOLS)
    base.update(det_plateau=RESET_PLATEAU, det_threshold=RESET_THRESHOLD, tag=0x71)
    assert await hm_regs.configure(tb, base) == 0, "the first set was rejected"
    slot = hm_regs.field(await hm_regs.read(tb, "STATUS"), 12, 2)
    await hm_regs.write(tb, "IRQ_STATUS", 0x3FF)

    # Reach the limit at the reset threshold and at 0x2000, where it is 25
    limits = {threshold: largest_plateau(7, threshold) for threshold in (RESET_THRESHOLD, 0x2000)}
    tb.log.info("largest det_plateau at N = 128: %s", {f"0x{t:04x}": p for t, p in limits.items()})
    assert limits[0x2000] == 25, f"largest det_plateau {limits[0x2000]} at 0x2000 and N = 128"

    # Commit one above the limit at the reset threshold, then send a burst on the set that stayed
    await reject(tb, dict(base, det_plateau=limits[RESET_THRESHOLD] + 1, tag=0x72), 1, slot)
    latencies = await send_burst(tb, probe, base, 0, -13.7)
    tags = {r.header["tag"] for r in tb.decoder.records}
    assert tags == {base["tag"]}, f"records carry tags {tags}, the active set has 0x{base['tag']:02x}"
    check_latencies(latencies, base, "after the rejected commit")

    # Commit each limit and check a burst on it, after the value one above it is rejected
    for number, (threshold, limit) in enumerate(limits.items()):
        if threshold != RESET_THRESHOLD:
            slot = hm_regs.field(await hm_regs.read(tb, "STATUS"), 12, 2)
            await reject(tb, dict(base, det_threshold=threshold, det_plateau=limit + 1, tag=0x73), 2, slot)
        edge = dict(base, det_threshold=threshold, det_plateau=limit, tag=0x74 + number)
        reason = await hm_regs.configure(tb, edge)
        assert reason == 0, f"det_threshold 0x{threshold:04x} det_plateau {limit} at N = 128 rejected with reason {reason}"
        latencies = await send_burst(tb, probe, edge, 1 + number, 21.9 - 9.1 * number)
        check_latencies(latencies, edge, f"det_threshold 0x{threshold:04x} det_plateau {limit}")
    count = 3 * SYMBOLS
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"
    assert await hm_regs.read(tb, "CNT_REJECTS") == 2, "CNT_REJECTS changed on an accepted commit"
