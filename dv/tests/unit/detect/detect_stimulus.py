"""Synthetic bursts in AWGN for the detector tests, built from the air interface rules."""

from types import SimpleNamespace

import numpy as np

from hm_model import airif, channel


def prbs(count):
    """Outputs of the 7-bit generator of the air interface, from the all-ones state."""
    state = 0x7F
    out = []
    for _ in range(count):
        bit = ((state >> 6) ^ (state >> 3)) & 1
        state = ((state << 1) | bit) & 0x7F
        out.append(bit)
    return out


def half_width(n):
    return n // 2 - n // 16 - 1


def training_block(n):
    """B(n), time-symmetric, at unit mean power."""
    h = half_width(n)
    bits = prbs(2 * h)
    coeff = np.array([(1 - 2 * bits[2 * i]) + 1j * (1 - 2 * bits[2 * i + 1]) for i in range(h)]) / np.sqrt(2)
    k = np.arange(1, h + 1)
    t = np.arange(n) - (n - 1) / 2
    block = (coeff[None, :] * 2 * np.cos(2 * np.pi * np.outer(t, k) / n)).sum(axis=1)
    return block / np.sqrt(np.mean(np.abs(block) ** 2))


def ofdm_symbol(n, cp, rng):
    """A random QPSK symbol on the occupied band with its prefix, unit power."""
    h = half_width(n)
    bins = np.zeros(n, complex)
    k = np.r_[-h:0, 1:h + 1] % n
    bins[k] = (rng.choice([-1, 1], k.size) + 1j * rng.choice([-1, 1], k.size)) / np.sqrt(2)
    body = np.fft.ifft(bins)
    body /= np.sqrt(np.mean(np.abs(body) ** 2))
    return np.concatenate([body[-cp:], body])


def _noise(rng, sigma, length, antennas):
    return sigma * (rng.standard_normal((length, antennas)) + 1j * rng.standard_normal((length, antennas)))


def _burst(n, cp, antennas, rng, sigma, tail):
    """One burst with a random offset over [-N/4, N/4), random phases per antenna, in noise."""
    block = training_block(n)
    signal = np.concatenate([block, block, ofdm_symbol(n, cp, rng), ofdm_symbol(n, cp, rng)[:tail]])
    epsilon = rng.uniform(-n / 4, n / 4)
    rotation = np.exp(2j * np.pi * epsilon * np.arange(signal.size) / n + 2j * np.pi * rng.uniform())
    gains = np.exp(2j * np.pi * rng.uniform(size=antennas))
    return (signal * rotation)[:, None] * gains[None, :] + _noise(rng, sigma, signal.size, antennas), epsilon


def _quantize(pieces, scale):
    samples = np.concatenate(pieces) * scale
    out = np.empty(samples.shape + (2,), np.int64)
    out[..., 0] = np.clip(np.round(samples.real), -2048, 2047)
    out[..., 1] = np.clip(np.round(samples.imag), -2048, 2047)
    return out


def stream(n, cp, antennas, bursts, snr_db, seed, scale=350.0, gap=(120, 320), tail=64):
    """Return (int samples [vectors, antennas, 2], burst starts, offsets)."""
    rng = np.random.default_rng(seed)
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    pieces = []
    starts = []
    offsets = []
    time = 0
    for index in range(bursts):
        # The detector is blind for about 2N vectors after reset
        quiet = int(rng.integers(*gap)) + (3 * n if index == 0 else 0)
        pieces.append(_noise(rng, sigma, quiet, antennas))
        time += quiet
        signal, epsilon = _burst(n, cp, antennas, rng, sigma, tail)
        pieces.append(signal)
        starts.append(time)
        offsets.append(epsilon)
        time += signal.shape[0]
    pieces.append(_noise(rng, sigma, gap[0], antennas))
    return _quantize(pieces, scale), starts, offsets


def reset_stream(n, cp, antennas, snr_db, seed, scale=350.0, cut=30, tail=64):
    """Bursts 0, 1 and 2 with burst 1 cut after 2N + cut vectors by a constant segment of 3N + 100.

    Returns (int samples, burst starts, first vector of the constant segment, its length).
    """
    rng = np.random.default_rng(seed)
    sigma = np.sqrt(10 ** (-snr_db / 10) / 2)
    pieces = [_noise(rng, sigma, 3 * n + 200, antennas)]
    starts = [3 * n + 200]
    first, _ = _burst(n, cp, antennas, rng, sigma, tail)
    pieces += [first, _noise(rng, sigma, 300, antennas)]
    starts.append(starts[0] + first.shape[0] + 300)
    second, _ = _burst(n, cp, antennas, rng, sigma, tail)
    pieces.append(second[: 2 * n + cut])
    constant_start = starts[1] + 2 * n + cut
    constant_length = 3 * n + 100
    phases = np.exp(2j * np.pi * rng.uniform(size=antennas))
    pieces.append(phases[None, :] + _noise(rng, sigma, constant_length, antennas))
    pieces.append(_noise(rng, sigma, 2 * n, antennas))
    starts.append(constant_start + constant_length + 2 * n)
    third, _ = _burst(n, cp, antennas, rng, sigma, tail)
    pieces += [third, _noise(rng, sigma, 200, antennas)]
    return _quantize(pieces, scale), starts, constant_start, constant_length


def train(fft_log2, half, antennas, snr_db, gaps, bursts, seed, symbols=2, cp=None):
    """ADC codes (lists per antenna) of air-interface bursts and their starts.

    Each burst after the first starts gaps[0] to gaps[1] vectors after the last sample of the one
    before, with QPSK data, CP = N/8 unless `cp` is given, pilot pairs at the band edges and a
    carrier offset over the acquisition range. An SNR of None sends the bursts without noise.
    """
    size = 1 << fft_log2
    key = [fft_log2, half, antennas, 1000 if snr_db is None else int(snr_db), seed, gaps[1]]
    if cp is not None and cp != size // 8:
        key.append(cp)
    else:
        cp = size // 8
    rng = np.random.default_rng(key)
    pieces = [[] for _ in range(antennas)]
    starts = []
    cursor = 0
    for number in range(bursts):
        cfg = airif.make_config(fft_log2=fft_log2, cp_len=cp, occ_half=half, pilot_bin=[-half, half - 1],
                                modulation=airif.QPSK, ant_mask=(1 << antennas) - 1, num_symbols=symbols)
        burst = airif.build_burst(cfg, rng)
        lead = 3 * size if number == 0 else int(rng.integers(gaps[0], gaps[1] + 1))
        tail = 3 * size if number == bursts - 1 else 0
        scenario = channel.Scenario(epsilon=float(rng.uniform(-size / 4 + 0.5, size / 4 - 0.5)), snr_db=snr_db)
        rx = channel.receive(burst, scenario, antennas, rng, lead=lead, tail=tail)
        for a in range(antennas):
            pieces[a].append(rx[a])
        starts.append(cursor + lead)
        cursor += len(rx[0])
    re, im = zip(*(channel.adc(np.concatenate(p)) for p in pieces))
    return list(re), list(im), starts


def tone_train(fft_log2, half, antennas, snr_db, length, gap, seed):
    """ADC codes of a CW tone on every antenna, noise and one air-interface burst.

    The tone has the level and SNR of the burst and runs for `length` vectors after 3N of noise. The
    burst starts `gap` vectors after the tone. Returns (re, im, tone start, burst start).
    """
    size = 1 << fft_log2
    rng = np.random.default_rng([fft_log2, half, antennas, int(snr_db), seed, length])

    # Send the tone as a burst of constant unit samples, so the channel gives it a carrier and a level
    tone = SimpleNamespace(fft_size=size, samples=np.ones(length, complex))
    scenario = channel.Scenario(epsilon=float(rng.uniform(-size / 4 + 0.5, size / 4 - 0.5)), snr_db=snr_db)
    first = channel.receive(tone, scenario, antennas, rng, lead=3 * size)

    cfg = airif.make_config(fft_log2=fft_log2, cp_len=size // 8, occ_half=half, pilot_bin=[-half, half - 1],
                            modulation=airif.QPSK, ant_mask=(1 << antennas) - 1, num_symbols=2)
    burst = airif.build_burst(cfg, rng)
    scenario = channel.Scenario(epsilon=float(rng.uniform(-size / 4 + 0.5, size / 4 - 0.5)), snr_db=snr_db)
    second = channel.receive(burst, scenario, antennas, rng, lead=gap, tail=3 * size)
    re, im = zip(*(channel.adc(np.concatenate([first[a], second[a]])) for a in range(antennas)))
    return list(re), list(im), 3 * size, len(first[0]) + gap


def interleave(re, im):
    """Samples [vectors, antennas, 2] from per-antenna codes."""
    return np.stack([np.stack(re, axis=1), np.stack(im, axis=1)], axis=2)


def write_hex(path, samples):
    """One 24-bit word per sample, I in the upper 12 bits, antennas of a vector consecutive."""
    flat = samples.reshape(-1, 2)
    words = ((flat[:, 0] & 0xFFF) << 12) | (flat[:, 1] & 0xFFF)
    path.write_text("\n".join(map("{:06x}".format, words.tolist())) + "\n")
    return words.size
