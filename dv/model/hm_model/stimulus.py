"""Burst streams for the top-level tests."""

from dataclasses import dataclass

import numpy as np

from . import airif, channel


@dataclass
class PlacedBurst:
    burst: airif.Burst
    scenario: channel.Scenario
    start: int


@dataclass
class Stream:
    """ADC codes per antenna and where each burst starts in them."""

    re: list
    im: list
    bursts: list

    @property
    def length(self):
        return len(self.re[0])


def burst_stream(cfgs, scenarios, num_antennas, rng, gap=600, tail=600, num_symbols=None, lead=None):
    """Concatenate bursts with `gap` vectors of noise before each and `tail` after the last.

    `lead`, when given, replaces the gap before the first burst.
    """
    pieces = [[] for _ in range(num_antennas)]
    placed = []
    cursor = 0
    for number, (cfg, scenario) in enumerate(zip(cfgs, scenarios)):
        burst = airif.build_burst(cfg, rng, num_symbols)
        after = tail if number == len(cfgs) - 1 else 0
        before = lead if number == 0 and lead is not None else gap
        rx = channel.receive(burst, scenario, num_antennas, rng, lead=before, tail=after)
        for a in range(num_antennas):
            pieces[a].append(rx[a])
        placed.append(PlacedBurst(burst, scenario, cursor + before))
        cursor += len(rx[0])
    re, im = [], []
    for a in range(num_antennas):
        r, i = channel.adc(np.concatenate(pieces[a]))
        re.append(r)
        im.append(i)
    return Stream(re, im, placed)


def random_offset(cfg, rng, guaranteed=True):
    """Offset drawn uniformly over the acquisition range, in subcarrier spacings."""
    quarter = airif.fft_size(cfg) / 4
    margin = 0.5 if guaranteed else 0.0
    return float(rng.uniform(-quarter + margin, quarter - margin))
