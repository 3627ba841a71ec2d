"""Own-symbol lock metric sweep."""

import argparse
import itertools
import json
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import ctrl_model as model  # noqa: E402
from hm_model import airif, channel, receiver, stimulus  # noqa: E402
from narrow_band_sweep import SYMBOLS, pilot_bins  # noqa: E402

DESCRIPTION = """Runs the detector and acquisition models over trains of bursts and records the detector and
acquisition peak metrics of every burst's first admission and of every later candidate inside its span, which
the burst's own CES and data symbols raise. It prints, per setting, channel, N, H and antenna count, the
bursts with an own-symbol lock that passes the fine estimate, the largest ratio of such a lock's detector
metric and of its acquisition metric to those of its burst, the bursts that one of these locks still
preempts past the sequencer's lock guard (and past a guard on the acquisition metric, for comparison), and
the spread of the first locks' detector metrics. The default sweep runs for about an hour with --jobs 4, so
make test leaves it out."""

# Detector and lock settings as (det_threshold, det_plateau, ACQ_LOCK)
SETTINGS = ((0x2000, 16, 0x2000), (0x2000, 16, 0x1000), (0x2000, 16, 0x0000), (0x1000, 16, 0x1000),
            (0x4000, 16, 0x4000))


def run_case(case):
    """Detector and acquisition metrics of the locks of one train of bursts."""
    log2, half, pairs, (threshold, plateau, lock), snr, multipath, seed, bursts, antennas = case
    size = 1 << log2
    cp = size // 8
    words = [log2, half, pairs, seed, int(snr), threshold, lock, int(multipath)]
    rng = np.random.default_rng(words if antennas == 4 else words + [antennas])
    bins = pilot_bins(half, pairs, "edge", rng)
    cfg = airif.make_config(fft_log2=log2, cp_len=cp, occ_half=half, pilot_bin=bins, modulation=airif.QPSK,
                            smooth_span=1, num_symbols=SYMBOLS, det_threshold=threshold, det_plateau=plateau,
                            ant_mask=(1 << antennas) - 1)
    gap = 2 * (size + cp)
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=snr, multipath=multipath)
                 for _ in range(bursts)]
    stream = stimulus.burst_stream([cfg] * bursts, scenarios, antennas, rng, gap=gap, tail=gap, lead=3 * size)
    options = receiver.Options(lock_threshold=lock, num_antennas=antennas)
    traces, _, _, _, _ = receiver.Receiver(options).front_end(stream.re, stream.im, [(0, cfg)])

    # Give every candidate to the burst in whose span it falls
    span = 2 * size + (SYMBOLS + 2) * (size + cp) + gap
    starts = [placed.start for placed in stream.bursts]
    first = [None] * bursts
    own = []
    ghosts = []
    for trace in traces:
        owner = [b for b, start in enumerate(starts) if start <= trace.candidate.time < start + span]
        if not owner:
            continue
        b = owner[0]
        passed = trace.acq.locked and trace.fine is not None and trace.fine.in_range
        metrics = (trace.candidate.peak_metric, trace.acq.peak_metric)
        if first[b] is None and passed and abs(trace.acq.start - starts[b]) <= size:
            first[b] = metrics
            continue
        entry = (b, trace.acq.start - starts[b], *metrics, passed)
        (own if first[b] is not None else ghosts).append(entry)
    return {"case": case, "first": first, "own": own, "ghosts": ghosts}


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("--sizes", type=int, nargs="+", default=[7, 8, 9])
    parser.add_argument("--halves", type=int, nargs="+", default=[32, 40, 48])
    parser.add_argument("--pairs", type=int, nargs="+", default=[2, 4])
    parser.add_argument("--snr", type=float, nargs="+", default=[10, 15, 20, 30, 40, 60])
    parser.add_argument("--settings", type=int, nargs="+", default=[0, 1, 2])
    parser.add_argument("--channels", nargs="+", default=["awgn", "taps"])
    parser.add_argument("--seeds", type=int, default=1)
    parser.add_argument("--bursts", type=int, default=20)
    parser.add_argument("--antennas", type=int, nargs="+", default=[1, 2, 4])
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--dump", help="file that takes every train's metrics as JSON lines")
    args = parser.parse_args()

    cases = []
    for log2, half, pairs, setting, snr, chan, seed, antennas in itertools.product(
            args.sizes, args.halves, args.pairs, args.settings, args.snr, args.channels, range(args.seeds),
            args.antennas):
        cases.append((log2, half, pairs, SETTINGS[setting], snr, chan == "taps", seed, args.bursts, antennas))
    print(f"sweep: {len(cases)} trains of {args.bursts} bursts on {args.jobs} workers", flush=True)

    began = time.time()
    rows = {}
    dump = open(args.dump, "w", encoding="utf-8") if args.dump else None
    with Pool(args.jobs) as pool:
        for done, result in enumerate(pool.imap_unordered(run_case, cases), 1):
            if dump:
                dump.write(json.dumps(result) + "\n")
            log2, half, pairs, setting, snr, multipath, _, _, antennas = result["case"]
            key = (setting, "taps" if multipath else "awgn", log2, half, antennas)
            row = rows.setdefault(key, {"bursts": 0, "missed": 0, "own": 0, "passed": 0, "ratio": 0.0,
                                        "acq_ratio": 0.0, "hit": 0, "left": 0, "acq_left": 0, "worst": "",
                                        "low": 65535, "high": 0, "ghosts": 0, "ghost": 0, "offset": None})
            first = [tuple(m) if m is not None else None for m in result["first"]]
            row["bursts"] += len(first)
            row["missed"] += sum(1 for m in first if m is None)
            locked = [m[0] for m in first if m is not None]
            if locked:
                row["low"] = min(row["low"], min(locked))
                row["high"] = max(row["high"], max(locked))

            # Apply the guard to every own-symbol lock that passed the fine estimate
            hit, left, acq_left = set(), set(), set()
            for b, offset, metric, acq_metric, passed in result["own"]:
                record, record_acq = first[b]
                if passed:
                    hit.add(b)
                    if not model.lock_refused(metric, record, offset, 1 << log2):
                        left.add(b)
                    if not model.lock_refused(acq_metric, record_acq, offset, 1 << log2):
                        acq_left.add(b)
                row["own"] += 1
                row["passed"] += int(passed)
                if not passed:
                    continue
                if row["offset"] is None or offset < row["offset"]:
                    row["offset"] = offset
                row["acq_ratio"] = max(row["acq_ratio"], acq_metric / max(record_acq, 1))
                ratio = metric / max(record, 1)
                if ratio > row["ratio"]:
                    row["ratio"] = ratio
                    row["worst"] = f"{metric}/{record} at {offset:+d}, P={pairs} {snr:.0f} dB"
            row["hit"] += len(hit)
            row["left"] += len(left)
            row["acq_left"] += len(acq_left)
            for _, _, metric, _, passed in result["ghosts"]:
                row["ghosts"] += int(passed)
                if passed:
                    row["ghost"] = max(row["ghost"], metric)
            if done % 50 == 0:
                print(f"sweep: {done} of {len(cases)} trains in {time.time() - began:.0f} s", flush=True)

    if dump:
        dump.close()
    # Print one row per setting, channel, N, H and antenna count, with detector metrics unless named acq
    print("det/plateau/lock     channel   N   H ant bursts missed own passed hit left max-ratio acq-left "
          "acq-ratio first-lock-range ghosts ghost-max first-offset  worst")
    for (setting, chan, log2, half, antennas), row in sorted(rows.items()):
        print(f"0x{setting[0]:04X}/{setting[1]}/0x{setting[2]:04X} {chan:5s} {1 << log2:4d} {half:3d} {antennas:3d} "
              f"{row['bursts']:6d} {row['missed']:6d} {row['own']:3d} {row['passed']:6d} {row['hit']:3d} "
              f"{row['left']:4d} {row['ratio']:9.3f} {row['acq_left']:8d} {row['acq_ratio']:9.3f} "
              f"{row['low']:6d}-{row['high']:5d} {row['ghosts']:6d} {row['ghost']:9d} {str(row['offset']):>12s}  "
              f"{row['worst']}", flush=True)


if __name__ == "__main__":
    main()
