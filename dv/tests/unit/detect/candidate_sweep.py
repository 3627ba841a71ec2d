"""Candidate timing sweep of the detector peak rule."""

import argparse
import itertools
import sys
import time
from multiprocessing import Pool
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "model"))

import detect_stimulus  # noqa: E402
from hm_model import detect  # noqa: E402

DESCRIPTION = """Runs the detector model over trains of bursts, either apart or each starting a few vectors after
the previous one has ended, and counts the candidates whose coarse start falls outside the acquisition window
(W/2 - 1 = 7 vectors of the burst start). It also gives how many vectors after the apex of the correlation
triangle each candidate is raised. The samples go to the detector without the ingress DC removal, which does
not change AWGN bursts. It runs for minutes, so make test leaves it out."""

SYMBOLS = 2
TOLERANCE = 7
THRESHOLD = 0x4000
PLATEAU = 16


def build(case):
    """ADC codes of a train of bursts and the burst starts."""
    log2, half, antennas, snr, gaps, seed, bursts = case
    return detect_stimulus.train(log2, half, antennas, snr, gaps, bursts, seed, symbols=SYMBOLS)


def run_case(case):
    """Early, late and missing candidates and the delays after the apex for one train."""
    log2, half, antennas, snr, gaps, seed, bursts = case
    size = 1 << log2
    y_re, y_im, starts = build(case)
    count = len(y_re[0])
    corr = detect.correlate(y_re, y_im, size)
    found, _ = detect.plateau(corr, np.full(count, size), np.full(count, THRESHOLD), np.full(count, PLATEAU))
    early, late, missed, delays = 0, 0, 0, []
    for index, start in enumerate(starts):
        end = starts[index + 1] + size if index + 1 < len(starts) else count
        mine = [c for c in found if start + size <= c.time < end]
        if not mine:
            missed += 1
            continue
        error = mine[0].peak_time - 2 * size - start
        early += error < -TOLERANCE
        late += error > TOLERANCE
        delays.append(mine[0].time - (start + 2 * size - 1))
    return case, (early, late, missed, delays)


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("--sizes", type=int, nargs="+", default=[10, 11])
    parser.add_argument("--halves", type=int, nargs="+", default=[32, 33, 34, 35, 36, 40, 43, 44, 48, 52, 60, 100, 200, 0],
                        help="occupied half-widths, 0 for the widest legal band")
    parser.add_argument("--antennas", type=int, nargs="+", default=[1, 2, 4])
    parser.add_argument("--snr", type=float, nargs="+", default=[10, 20, 35])
    parser.add_argument("--gaps", nargs="+", default=["apart", "close"])
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--bursts", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = []
    for log2, half, antennas, snr, gap, seed in itertools.product(args.sizes, args.halves, args.antennas, args.snr,
                                                                  args.gaps, range(args.seeds)):
        size = 1 << log2
        half = 7 * size // 16 - 1 if half == 0 else half
        if half > 7 * size // 16 - 1:
            continue
        span = (size + size // 8, 2 * size) if gap == "apart" else (0, size)
        cases.append((log2, half, antennas, snr, span, seed, args.bursts))
    print(f"sweep: {len(cases)} trains of {args.bursts} bursts on {args.jobs} workers", flush=True)

    began = time.time()
    totals = {}
    with Pool(args.jobs) as pool:
        for done, (case, results) in enumerate(pool.imap_unordered(run_case, cases), 1):
            log2, half, antennas, snr, span, _, bursts = case
            key = (1 << log2, half, antennas, snr, "close" if span[0] == 0 else "apart")
            row = totals.setdefault(key, [0, 0, 0, 0, []])
            row[0] += bursts
            for index, value in enumerate(results):
                row[index + 1] += value
            if done % 10 == 0 or done == len(cases):
                print(f"sweep: {done} of {len(cases)} trains in {time.time() - began:.0f} s", flush=True)

    print("   N   H  A  SNR gaps   bursts early late missed vectors from apex to candidate (min/median/max)")
    for key, (bursts, early, late, missed, delays) in sorted(totals.items()):
        size, half, antennas, snr, gaps = key
        spread = f"{min(delays)}/{int(np.median(delays))}/{max(delays)}" if delays else "-"
        print(f"{size:4d} {half:3d} {antennas:2d} {snr:4.0f} {gaps:6s} {bursts:6d} {early:5d} {late:4d} {missed:6d} "
              f"{spread}", flush=True)


if __name__ == "__main__":
    main()
