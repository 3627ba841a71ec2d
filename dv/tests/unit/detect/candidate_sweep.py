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

DESCRIPTION = """Runs the detector model over trains of bursts, apart, one symbol period apart or each starting a
few vectors after the previous one has ended, and counts the candidates whose coarse start falls outside the
smallest and the largest acquisition window (more than W/2 - 1 = 3 and 7 vectors from the burst start). It also
gives the largest error and how many vectors after the apex of the correlation triangle each candidate is
raised. The samples go to the detector without the ingress DC removal, which does not change AWGN bursts. It
runs for minutes to hours, so make test leaves it out."""

SYMBOLS = 2
NARROW = 3
WIDE = 7
THRESHOLD = 0x4000
PLATEAU = 16


def build(case):
    """ADC codes of a train of bursts and the burst starts."""
    log2, half, antennas, snr, gaps, seed, bursts, cp = case
    return detect_stimulus.train(log2, half, antennas, snr, gaps, bursts, seed, symbols=SYMBOLS, cp=cp)


def run_case(case):
    """Candidates beyond 3 and 7 vectors, missing ones, the errors and the delays after the apex for one train."""
    log2, half, antennas, snr, gaps, seed, bursts, cp = case
    size = 1 << log2
    y_re, y_im, starts = build(case)
    count = len(y_re[0])
    corr = detect.correlate(y_re, y_im, size)
    found, _ = detect.plateau(corr, np.full(count, size), np.full(count, THRESHOLD), np.full(count, PLATEAU))
    narrow, wide, missed, errors, delays = 0, 0, 0, [], []
    for index, start in enumerate(starts):
        end = starts[index + 1] + size if index + 1 < len(starts) else count
        mine = [c for c in found if start + size <= c.time < end]
        if not mine:
            missed += 1
            continue
        error = mine[0].coarse_start - start
        narrow += abs(error) > NARROW
        wide += abs(error) > WIDE
        errors.append(error)
        delays.append(mine[0].time - (start + 2 * size - 1))
    return case, (narrow, wide, missed, errors, delays)


def main():
    parser = argparse.ArgumentParser(description=DESCRIPTION)
    parser.add_argument("--sizes", type=int, nargs="+", default=[10, 11])
    parser.add_argument("--halves", type=int, nargs="+",
                        default=[32, 33, 34, 35, 36, 40, 43, 44, 48, 52, 53, 60, 100, 200, 0],
                        help="occupied half-widths, 0 for the widest legal band")
    parser.add_argument("--antennas", type=int, nargs="+", default=[1, 2, 4])
    parser.add_argument("--snr", type=float, nargs="+", default=[10, 20, 35], help="SNR in dB, inf for no noise")
    parser.add_argument("--prefix", type=int, nargs="+", default=[8], help="CP as N divided by this")
    parser.add_argument("--gaps", nargs="+", default=["apart", "close"], choices=["apart", "close", "symbol"])
    parser.add_argument("--seeds", type=int, default=2)
    parser.add_argument("--bursts", type=int, default=8)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    cases = []
    for log2, half, antennas, snr, prefix, gap, seed in itertools.product(
            args.sizes, args.halves, args.antennas, args.snr, args.prefix, args.gaps, range(args.seeds)):
        size = 1 << log2
        half = 7 * size // 16 - 1 if half == 0 else half
        if half > 7 * size // 16 - 1:
            continue
        cp = size // prefix
        span = {"apart": (size + size // 8, 2 * size), "close": (0, size), "symbol": (size + cp, size + cp)}[gap]
        cases.append((log2, half, antennas, None if np.isinf(snr) else snr, span, seed, args.bursts, cp))
    print(f"sweep: {len(cases)} trains of {args.bursts} bursts on {args.jobs} workers", flush=True)

    # Collect per case and per size
    began = time.time()
    totals = {}
    sizes = {}
    with Pool(args.jobs) as pool:
        for done, (case, results) in enumerate(pool.imap_unordered(run_case, cases), 1):
            log2, half, antennas, snr, span, _, bursts, cp = case
            gap = "close" if span[0] == 0 else "symbol" if span[0] == span[1] else "apart"
            key = (1 << log2, half, antennas, -1 if snr is None else snr, cp, gap)
            for row in (totals.setdefault(key, [0, 0, 0, 0, [], []]), sizes.setdefault(1 << log2, [0, 0, 0, 0, [], []])):
                row[0] += bursts
                for index, value in enumerate(results):
                    row[index + 1] += value
            if done % 10 == 0 or done == len(cases):
                print(f"sweep: {done} of {len(cases)} trains in {time.time() - began:.0f} s", flush=True)

    def spread(values):
        return f"{min(values)}/{int(np.median(values))}/{max(values)}" if values else "-"

    print("   N   H  A  SNR   CP gaps   bursts  >3  >7 missed error (min/median/max) apex to candidate (min/median/max)")
    for key, (bursts, narrow, wide, missed, errors, delays) in sorted(totals.items()):
        size, half, antennas, snr, cp, gap = key
        level = "  -" if snr < 0 else f"{snr:3.0f}"
        print(f"{size:4d} {half:3d} {antennas:2d} {level:>4s} {cp:4d} {gap:6s} {bursts:6d} {narrow:3d} {wide:3d} "
              f"{missed:6d} {spread(errors):>20s} {spread(delays):>20s}", flush=True)
    print("   N  bursts  >3  >7 missed largest |error| apex to candidate (min/median/max)")
    for size, (bursts, narrow, wide, missed, errors, delays) in sorted(sizes.items()):
        largest = max((abs(e) for e in errors), default=0)
        print(f"{size:4d} {bursts:7d} {narrow:3d} {wide:3d} {missed:6d} {largest:15d} {spread(delays):>20s}", flush=True)


if __name__ == "__main__":
    main()
