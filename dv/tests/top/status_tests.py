"""Top-level tests of the last-burst registers and the coherence check."""

import os

import cocotb
import numpy as np
from cocotb.triggers import ClockCycles

import hm_regs
import tracking_tests as tracking
from hm_env import ExpectedBurst
from hm_model import airif, channel, receiver, stimulus
from hm_reconfig import kept_symbols, symbol_end
from hm_replay_env import has_control_registers
from reconfig_tests import IRQ_ALL, bench, full_load_config, irq_mask

BUILD = int(os.environ.get("HM_BUILD", "0"))

# Cause codes of LB_RESULT
CAUSE_PREEMPTION = 1
CAUSE_COHERENCE = 6


def lb_fields(result):
    return {"symbols": result & 0x3FF, "cause": (result >> 16) & 7, "done": (result >> 21) & 1}


@cocotb.test()
async def lb_result_after_preemption(dut):
    """A burst cut by a newer one shows CAUSE 1 in LB_RESULT once its abort record has left, then the newer one shows 0."""
    tb, h = await bench(dut, seed=71)
    cfg = full_load_config(7, 16, tag=0x70, num_symbols=20)
    await h.start(cfg)

    # Start the newer burst four vectors after the end of data symbol 5 of the older one
    one = h.burst_chunk([cfg], tail=0)
    two = h.burst_chunk([cfg], lead=0)
    cut = symbol_end(one.bursts[0].start, cfg, 5) + 1 + 4
    re = [np.concatenate([a[:cut], b]) for a, b in zip(one.re, two.re)]
    im = [np.concatenate([a[:cut], b]) for a, b in zip(one.im, two.im)]
    stream = stimulus.Stream(re, im, [one.bursts[0], stimulus.PlacedBurst(two.bursts[0].burst, two.bursts[0].scenario, cut)])
    first = h.send_stream(stream, cfg["sample_period"])
    old, new = h.plan(stream, first)
    old.kept = kept_symbols(old.start, cfg, new.start)
    old.slot = new.slot = h.slot
    tb.log.info("older burst keeps %d of %d symbols", old.kept, cfg["num_symbols"])

    # Read the last-burst registers as soon as the older burst's abort record is out
    for _ in range(20_000):
        if old.aborts or tb.watchdog.failed:
            break
        await ClockCycles(dut.clk, 8)
    assert old.aborts, "the older burst was not closed by an abort record"
    ident = await hm_regs.read(tb, "LB_ID")
    result = await hm_regs.read(tb, "LB_RESULT")
    seen = {"burst_id": ident & 0xFF, **lb_fields(result)}
    want = {"burst_id": old.burst_id, "symbols": old.kept, "cause": CAUSE_PREEMPTION, "done": 1}
    tb.log.info("after the abort record: LB_ID 0x%08x, LB_RESULT 0x%08x, %s, expected %s", ident, result, seen, want)
    new_out = len(new.symbols)
    assert seen == want, f"LB_* after the preempted burst closed: {seen}, expected {want} ({new_out} records of the newer burst out)"

    # The newer burst closes last and shows no cause
    await h.drain()
    await h.wait_complete([old, new], 100_000)
    await h.check_last_burst(new, "newer burst")
    h.expected.update(CNT_BURSTS=2, CNT_ABORTS=1, CNT_DROPPED_SYMBOLS=cfg["num_symbols"] - old.kept)
    await h.check_counters("preemption")
    await h.check_irq(irq_mask("COMMIT_APPLIED", "BURST_ADMITTED", "BURST_DONE", "BURST_ABORT"), "preemption")

    # Latency after a cut is the subject of the R3 test, so it is only logged here
    h.finish(allow_latency=True)


# Carrier steps after the training block in subcarriers, and whether the check must cut the burst.
# At CP = N/16 the steps of +0.04 and -0.03 lie beyond the limit of the former rotation rule. The channel
# is flat, because the four-tap channel at N = 128 makes the model miss lock on about one burst in five.
COHERENCE_STEPS = ((0.04, False), (-0.03, False), (1.0, True), (0.02, False), (-1.0, True))


@cocotb.test()
async def coherence_check(dut):
    """Bursts whose carrier steps after the training block by a few hundredths or by a whole subcarrier."""
    tb = await tracking.bench(dut, seed=72)
    checked = has_control_registers(dut.u_top)
    tb.log.info("check input of hm_ctrl %s", "present" if checked else "absent")
    assert checked, "hm_ctrl has no input for the channel estimator's check, so the test cannot run"
    options = receiver.Options(num_antennas=tb.num_antennas, track_loop=tb.track_loop, coherence_check=True)
    evaluate = type(tb.stream).evaluate
    tb.stream.evaluate = lambda: evaluate(tb.stream, options)
    await hm_regs.write(tb, "IRQ_ENABLE", IRQ_ALL)

    # Plan the bursts at the smallest prefix
    cfg = tracking.sized_config(7, 8, num_symbols=6, modulation=airif.QPSK, tag=0x61)
    assert await tracking.configure(tb, cfg) == 0, "set rejected"
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, tb.rng), snr_db=40.0, drift=step) for step, _ in COHERENCE_STEPS]
    stream = stimulus.burst_stream([cfg] * len(scenarios), scenarios, tb.num_antennas, tb.rng, gap=600, tail=600,
                                   lead=tracking.lead_vectors(cfg))
    for placed in stream.bursts:
        tb.scoreboard.expect(ExpectedBurst(cfg, placed.burst))
    tb.send(stream.re, stream.im)

    # Check the plan against the model
    failing = [number for number, (_, fails) in enumerate(COHERENCE_STEPS) if fails]
    model = [t for t in tb.stream.run.bursts if t.admitted]
    predicted = [t.burst_id for t in model if t.coherence_failed]
    ratios = [round(abs(complex(*t.chest.coherence[:2])) / max(t.chest.coherence[2], 1), 3) for t in model]
    tb.log.info("model: %d bursts admitted, check fails for %s, |C|/E %s", len(model), predicted, ratios)
    assert predicted == failing, f"the model cuts bursts {predicted}, the test plans {failing}"

    # Wait for every record; failing bursts leave only their abort record
    await tb.drain_inputs()
    count = cfg["num_symbols"] * (len(COHERENCE_STEPS) - len(failing)) + len(failing)
    await tb.wait_records(count, 200_000)
    await ClockCycles(dut.clk, 200)
    for number in failing:
        records = [r.header for r in tb.decoder.records if r.header["burst_id"] == number]
        tb.log.info("burst %d: %d records, abort %s", number, len(records), [(h["abort"], h["none_valid"]) for h in records])
        assert [(h["abort"], h["none_valid"]) for h in records] == [(1, 1)], f"burst {number} was not closed by one abort record with none valid"
    tb.assert_clean()
    assert tb.scoreboard.model_checked == count, f"{tb.scoreboard.model_checked} of {count} records compared with the model"

    # Check the last burst's cut and the counters
    ident = await hm_regs.read(tb, "LB_ID")
    seen = lb_fields(await hm_regs.read(tb, "LB_RESULT"))
    fails = await hm_regs.read(tb, "CNT_COHERENCE_FAILS")
    aborts = await hm_regs.read(tb, "CNT_ABORTS")
    dropped = await hm_regs.read(tb, "CNT_DROPPED_SYMBOLS")
    errors = await hm_regs.read(tb, "CNT_CHEST_ERRORS")
    pending = await hm_regs.read(tb, "IRQ_STATUS")
    tb.log.info("LB_ID 0x%08x, LB_RESULT %s, CNT_COHERENCE_FAILS %d, CNT_ABORTS %d, CNT_DROPPED_SYMBOLS %d, "
                "CNT_CHEST_ERRORS %d, IRQ_STATUS 0x%03x", ident, seen, fails, aborts, dropped, errors, pending)
    last = len(COHERENCE_STEPS) - 1
    assert ident & 0xFF == last and ident >> 31, f"LB_ID 0x{ident:08x}, expected burst {last} with VALID"
    assert seen == {"symbols": 0, "cause": CAUSE_COHERENCE, "done": 1}, f"LB_RESULT {seen}"
    assert (fails, aborts, dropped) == (len(failing), len(failing), len(failing) * cfg["num_symbols"]), \
        f"CNT_COHERENCE_FAILS {fails}, CNT_ABORTS {aborts}, CNT_DROPPED_SYMBOLS {dropped}"
    assert errors == 0, f"CNT_CHEST_ERRORS {errors}"
    assert pending & irq_mask("BURST_ABORT"), "BURST_ABORT not set"
