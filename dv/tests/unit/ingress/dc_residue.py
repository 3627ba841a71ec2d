"""EVM cost of the DC remover on whole bursts."""

import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
for path in (HERE.parents[2] / "model", HERE):
    sys.path.insert(0, str(path))

from hm_model import airif, channel, stimulus  # noqa: E402
from hm_model import float as reference  # noqa: E402

from ingress_ref import DC_FRACTION, DC_SHIFT, dc_remove_stream  # noqa: E402

GAP = 2000


def run_case(n_fft, epsilon, snr_db, bursts, seed, shift, fraction, freeze_lag, dc_offset=0):
    """EVM in dB and bit errors with and without DC removal for `bursts` bursts.

    Both receptions use the true start and carrier offset, so their difference is
    the cost of the DC residue alone. `freeze_lag` counts vectors after the second
    training copy.
    """
    rng = np.random.default_rng(seed)
    cfg = airif.make_config(fft_log2=int(np.log2(n_fft)), cp_len=n_fft // 8,
                            occ_half=n_fft // 2 - n_fft // 16 - 1,
                            pilot_bin=[-n_fft // 4, -n_fft // 8, n_fft // 8, n_fft // 4])
    scenario = channel.Scenario(epsilon=epsilon, snr_db=snr_db)
    results = {"dc": [0.0, 0.0, 0], "off": [0.0, 0.0, 0]}
    for _ in range(bursts):
        stream = stimulus.burst_stream([cfg], [scenario], 4, rng, gap=GAP, tail=64)
        start = stream.bursts[0].start
        burst = stream.bursts[0].burst
        freeze = start + 2 * n_fft + freeze_lag
        hold = np.zeros(stream.length, dtype=bool)
        hold[freeze:] = True

        # Remove the DC with the bit-exact loop, started from the ADC offset
        cleaned = []
        for r, i in zip(stream.re, stream.im):
            state = dc_offset << fraction
            y_re = dc_remove_stream(np.asarray(r) + dc_offset, hold, shift, fraction, state)
            y_im = dc_remove_stream(np.asarray(i) + dc_offset, hold, shift, fraction, state)
            cleaned.append(y_re + 1j * y_im)
        ideal = [np.asarray(r) + 1j * np.asarray(i) for r, i in zip(stream.re, stream.im)]

        # Receive both and score the data points and hard bits
        for name, rx in (("dc", cleaned), ("off", ideal)):
            out = reference.Receiver(cfg).run(rx, start=start, epsilon=epsilon)
            for sym in out.symbols:
                ref = burst.points[sym.symbol]
                results[name][0] += np.sum(np.abs(sym.points - ref) ** 2)
                results[name][1] += np.sum(np.abs(ref) ** 2)
                sent = burst.bits[sym.symbol]
                results[name][2] += int(np.sum(reference.hard_bits(sym.llr) != sent))
    return {name: (10 * np.log10(e / p), errors) for name, (e, p, errors) in results.items()}


def main():
    parser = argparse.ArgumentParser(description="EVM cost of the DC remover on whole bursts")
    parser.add_argument("--bursts", type=int, default=4)
    parser.add_argument("--shift", type=int, default=DC_SHIFT)
    parser.add_argument("--fraction", type=int, default=DC_FRACTION)
    parser.add_argument("--sizes", type=int, nargs="+", default=[512])
    parser.add_argument("--offsets", type=float, nargs="+", default=[10.3, -37.5])
    parser.add_argument("--lags", type=int, nargs="+", default=[24])
    parser.add_argument("--snr", type=float, default=30.0)
    parser.add_argument("--dc", type=int, default=0)
    args = parser.parse_args()
    print(f"DC shift {args.shift}, fraction {args.fraction}, {args.bursts} bursts per case, "
          f"{args.snr} dB, 64-QAM, four antennas")
    print(f"{'N':>5} {'epsilon':>8} {'lag':>4} {'EVM off':>8} {'EVM dc':>8} {'cost dB':>8} {'errors off':>10} "
          f"{'errors dc':>9}")
    for n_fft in args.sizes:
        for epsilon in args.offsets:
            for lag in args.lags:
                res = run_case(n_fft, epsilon, args.snr, args.bursts, seed=11, shift=args.shift,
                               fraction=args.fraction, freeze_lag=lag, dc_offset=args.dc)
                (evm_off, err_off), (evm_dc, err_dc) = res["off"], res["dc"]
                print(f"{n_fft:5d} {epsilon:8.2f} {lag:4d} {evm_off:8.2f} {evm_dc:8.2f} "
                      f"{evm_dc - evm_off:8.3f} {err_off:10d} {err_dc:9d}", flush=True)


if __name__ == "__main__":
    main()
