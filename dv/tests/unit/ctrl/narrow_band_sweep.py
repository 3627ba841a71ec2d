"""Data-symbol lock sweep."""

import argparse
import itertools
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

from hm_model import airif, channel, receiver, stimulus  # noqa: E402

SYMBOLS = 6
ANTENNAS = 4

DESCRIPTION = """Runs the detector and acquisition models over trains of bursts and counts, for every occupied
band and pilot map, the candidates that the data symbols of a burst raise and how many of them lock and
preempt the burst. The bound of the validator's NARROW_BAND rule comes from this sweep. It runs for
minutes, so make test leaves it out."""

# Detector settings as (det_threshold, det_plateau): the reset pair, the largest
# plateau that the plateau rule allows at the reset threshold, and a lower threshold
# with its reset and largest plateau. Plateau limits are those of N = 128.
SETTINGS = ((0x4000, 16), (0x4000, 21), (0x2000, 16), (0x2000, 25))


def pilot_bins(half, pairs, placement, rng):
    """Lower bins of `pairs` pairs in +-`half`: at both edges, evenly spread, or drawn at random."""
    if pairs == 1:
        return [-half]
    if placement == "edge":
        inner = np.linspace(-half, half - 1, pairs).round().astype(int)[1:-1]
        bins = [-half, half - 1, *inner]
    elif placement == "spread":
        step = 2 * half / pairs
        bins = [int(round(-half + step / 2 + i * step)) - 1 for i in range(pairs)]
        bins[0], bins[-1] = -half, half - 1
    else:
        while True:
            free = [k for k in range(-half + 1, half - 2) if k not in (-2, -1, 0)]
            bins = [-half, half - 1, *rng.choice(free, size=pairs - 2, replace=False)]
            cfg = {"occ_half": half, "pilot_bin": sorted(int(k) for k in bins)}
            if airif.check_pilot_map(cfg) is None:
                break
    bins = sorted(int(k) for k in bins)
    for index, k in enumerate(bins):
        if k in (-1, 0):
            bins[index] = 1 if k == 0 else -2
    return bins


def run_case(case):
    """Outcome of one train of bursts."""
    log2, half, pairs, placement, (threshold, plateau), snr, seed, bursts = case
    size = 1 << log2
    cp = size // 8
    rng = np.random.default_rng([log2, half, pairs, seed, int(snr or 99), threshold, plateau])
    bins = pilot_bins(half, pairs, placement, rng)
    cfg = airif.make_config(fft_log2=log2, cp_len=cp, occ_half=half, pilot_bin=bins, modulation=airif.QPSK,
                            smooth_span=1, num_symbols=SYMBOLS, det_threshold=threshold, det_plateau=plateau)
    if airif.check_pilot_map(cfg) is not None:
        return None
    gap = 2 * (size + cp)
    scenarios = [channel.Scenario(epsilon=stimulus.random_offset(cfg, rng), snr_db=snr) for _ in range(bursts)]
    stream = stimulus.burst_stream([cfg] * bursts, scenarios, ANTENNAS, rng, gap=gap, tail=gap, lead=3 * size)
    traces, alarms, _, _, _ = receiver.Receiver(receiver.Options()).front_end(stream.re, stream.im, [(0, cfg)])

    # Give every candidate to the burst in whose span it falls
    span = 2 * size + (SYMBOLS + 2) * (size + cp) + gap
    starts = [placed.start for placed in stream.bursts]
    admitted = [0] * bursts
    data_candidates = 0
    data_locks = 0
    worst_metric = 0
    for trace in traces:
        owner = [b for b, start in enumerate(starts) if start <= trace.candidate.time < start + span]
        if not owner:
            continue
        first = admitted[owner[0]] == 0 and trace.admitted
        if trace.admitted:
            admitted[owner[0]] += 1
        if first:
            continue
        data_candidates += 1
        data_locks += int(trace.admitted)
        worst_metric = max(worst_metric, trace.acq.peak_metric)
    return {
        "case": case,
        "bins": bins,
        "repeated": sum(1 for count in admitted if count > 1),
        "missed": sum(1 for count in admitted if count == 0),
        "candidates": data_candidates,
        "locks": data_locks,
        "metric": worst_metric,
        "alarms": len(alarms),
    }


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("--sizes", type=int, nargs="+", default=[7])
    parser.add_argument("--pairs", type=int, nargs="+", default=[1, 2, 3, 4, 6])
    parser.add_argument("--ratios", type=float, nargs="+", default=[2, 3, 4, 5, 6, 8, 10, 12])
    parser.add_argument("--halves", type=int, nargs="+", help="occupied half-widths, instead of --ratios")
    parser.add_argument("--placements", nargs="+", default=["edge", "spread", "random"])
    parser.add_argument("--snr", nargs="+", default=["20", "25", "30", "35", "40", "45", "none"])
    parser.add_argument("--settings", type=int, nargs="+", default=list(range(len(SETTINGS))))
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--bursts", type=int, default=10)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = []
    widths = [("half", h) for h in args.halves] if args.halves else [("ratio", r) for r in args.ratios]
    for log2, pairs, (kind, width), placement in itertools.product(args.sizes, args.pairs, widths, args.placements):
        size = 1 << log2
        half = width if kind == "half" else int(round(width * pairs))
        if half > 7 * size // 16 - 1 or half < 2 * pairs or (pairs == 1 and half != 2) or (pairs <= 2 and placement != "edge"):
            continue
        for setting, snr, seed in itertools.product(args.settings, args.snr, range(args.seeds)):
            snr_db = None if snr == "none" else float(snr)
            cases.append((log2, half, pairs, placement, SETTINGS[setting], snr_db, seed, args.bursts))
    print(f"sweep: {len(cases)} trains of {args.bursts} bursts on {args.jobs} workers", flush=True)

    began = time.time()
    totals = {}
    with Pool(args.jobs) as pool:
        for done, result in enumerate(pool.imap_unordered(run_case, cases), 1):
            if result is None:
                continue
            log2, half, pairs, placement, setting, snr, _, bursts = result["case"]
            key = (log2, pairs, half, placement)
            row = totals.setdefault(key, {"bursts": 0, "repeated": 0, "missed": 0, "candidates": 0, "locks": 0,
                                          "metric": 0, "worst": ""})
            row["bursts"] += bursts
            for name in ("repeated", "missed", "candidates", "locks"):
                row[name] += result[name]
            if result["repeated"] and not row["worst"]:
                row["worst"] = f"0x{setting[0]:04X}/{setting[1]} {snr} dB"
            row["metric"] = max(row["metric"], result["metric"])
            if done % 50 == 0:
                print(f"sweep: {done} of {len(cases)} trains in {time.time() - began:.0f} s", flush=True)

    print("  N  P   H  H/P placement  bursts repeated missed data-candidates data-locks worst-metric first-failure")
    for (log2, pairs, half, placement), row in sorted(totals.items()):
        print(f"{1 << log2:4d} {pairs:2d} {half:3d} {half / pairs:4.1f} {placement:9s} {row['bursts']:6d} "
              f"{row['repeated']:8d} {row['missed']:6d} {row['candidates']:15d} {row['locks']:10d} "
              f"{row['metric']:12d} {row['worst']}", flush=True)


if __name__ == "__main__":
    main()
