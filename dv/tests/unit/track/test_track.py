"""Pilot tracker tests."""

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    RTL / "chest" / "hm_chest_pkg.sv",
    *read_filelist("track/track.f"),
]


def test_track():
    print("hm_track", flush=True)
    run_cocotb(
        area="snr/track",
        toplevel="hm_track",
        sources=SOURCES,
        test_module="track_tb",
    )


def test_error_bounds():
    """Fixed-point results of the reference against float64 on the same integers."""
    import math

    import numpy as np

    import track_ref
    from chest_ref import seq_bit
    from track_scene import spread_bins

    rng = np.random.default_rng(77)
    worst = {"pair": 0.0, "slope": 0.0, "phase rate": 0.0, "pair rate": 0.0}

    # Limited pair estimate
    for _ in range(4000):
        scale = 10 ** rng.uniform(1, 4.3)
        pair = tuple(tuple(int(v) for v in np.clip(np.round(rng.normal(0, scale, 2)), -32768, 32767))
                     for _ in range(2))
        (lr, li), (ur, ui) = pair
        energy = (lr - ur) ** 2 + (li - ui) ** 2
        if energy == 0:
            continue
        exact = max(-1.0, min(1.0, ((lr + ur) * (lr - ur) + (li + ui) * (li - ui)) / energy))
        error = abs(track_ref.pair_estimate(pair) / 2 ** 14 - exact)
        worst["pair"] = max(worst["pair"], error / 2 ** -12)
    print(f"pair estimate: worst error {worst['pair']:.3f} of its bound", flush=True)

    # Measured slope on exact angles
    for trial in range(300):
        size = 1 << int(rng.integers(7, 12))
        bins = spread_bins(size, int(rng.integers(2, 17)), rng=rng)
        symbol = int(rng.integers(0, 127))
        slope_turns = rng.uniform(-0.3, 0.3) / size
        common = rng.uniform(-math.pi, math.pi)
        sign = -1 if seq_bit(symbol) else 1
        pairs = []
        for k in bins:
            phase = common - 2 * math.pi * slope_turns * (k + 0.5) + rng.normal(0, 0.05)
            amplitude = rng.uniform(2000, 12000)
            z = sign * amplitude * np.exp(1j * phase) / 2
            pairs.append(((int(round(z.real)), int(round(z.imag))), (int(round(-z.real)), int(round(-z.imag)))))
        cpe = track_ref.correction(pairs, symbol)["angle"]
        numerator, denominator = track_ref.slope_sums(pairs, symbol, cpe, [b & 0x7FF for b in bins])
        got = track_ref.measured_slope(numerator, denominator)
        vector = sum(sign * complex(lr - ur, li - ui) for (lr, li), (ur, ui) in pairs)
        xs = np.array([2 * k + 1 for k in bins], dtype=float)
        angles = np.array([math.remainder(math.atan2(sign * (li - ui), sign * (lr - ur)) - math.atan2(vector.imag, vector.real),
                                          2 * math.pi) / (2 * math.pi) * 2 ** 16 for (lr, li), (ur, ui) in pairs])
        centred = xs - xs.mean()
        exact = 8 * float(np.sum(centred * angles)) / float(np.sum(centred ** 2))
        bound = 1 + 8 * 7.2 * np.sum(np.abs(centred)) / np.sum(centred ** 2)
        if abs(exact) < 32000:
            worst["slope"] = max(worst["slope"], abs(got - exact) / bound)
    print(f"measured slope: worst error {worst['slope']:.3f} of its bound", flush=True)

    # Period rates
    for _ in range(3000):
        n = int(rng.integers(7, 12))
        length = (1 << n) + int(rng.integers((1 << n) // 16, (1 << n) // 4 + 1))
        period = int(rng.integers(2, 9))
        count = period * int(rng.integers(1, 17))
        context = track_ref.Context()
        context.phase_sum = int(rng.integers(-(period - 1) << 31, (period - 1) << 31))
        context.pair_sum = int(rng.integers(-count << 14, (count << 14) + 1))
        context.pair_count = count
        context.reference = 0
        q_phase, z_phase = track_ref.recip16((period - 1) * length)
        phase_rate = (context.phase_sum * q_phase) >> (32 - z_phase)
        span = (period - 1) * length
        exact = context.phase_sum / span
        worst["phase rate"] = max(worst["phase rate"], abs(phase_rate - exact) / (2 ** -14 * abs(exact) + 1))
        q_pair, z_pair = track_ref.recip16(count)
        pair_rate = (-context.pair_sum * q_pair) >> (14 + n - z_pair)
        exact = -context.pair_sum * 2 ** (18 - n) / count
        worst["pair rate"] = max(worst["pair rate"], abs(pair_rate - exact) / (2 ** -14 * abs(exact) + 1))
    print(f"phase rate: worst {worst['phase rate']:.3f}, pair rate: worst {worst['pair rate']:.3f} of the bounds",
          flush=True)
    assert all(value <= 1.0 for value in worst.values()), worst
