"""Reference of the ingress conditioning, written from the ingress specification."""

import numpy as np

DC_FRACTION = 20
DC_SHIFT = 16
DC_STATE_WIDTH = 32


def saturate(value, bits=12):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def dc_correction(state, fraction=DC_FRACTION):
    """DC estimate rounded half up to whole LSBs."""
    return (state + (1 << (fraction - 1))) >> fraction


def dc_next(x, state, shift=DC_SHIFT, fraction=DC_FRACTION):
    return state + (((x << fraction) - state) >> shift)


class DcModel:
    """DC removal of one antenna, both components."""

    def __init__(self):
        self.state = [0, 0]

    def step(self, re, im, update=True):
        out = []
        for index, x in enumerate((re, im)):
            d = self.state[index]
            out.append(saturate(x - dc_correction(d)))
            if update:
                self.state[index] = dc_next(x, d)
        return tuple(out)


def dc_remove_stream(x, hold, shift=DC_SHIFT, fraction=DC_FRACTION, state=0):
    """DC removal of one component of one antenna, with the update skipped where `hold` is set."""
    out = []
    for value, frozen in zip((int(v) for v in x), hold):
        out.append(saturate(value - dc_correction(state, fraction)))
        if not frozen:
            state = dc_next(value, state, shift, fraction)
    return np.array(out)


def window_power(samples):
    """power_o of one antenna from its output samples over one window."""
    total = sum(re * re + im * im for re, im in samples)
    return min(total >> 15, 65535)


def agc_step(gain, peak, target):
    if peak >= 4 * target:
        step = -4
    elif 4 * peak >= 5 * target:
        step = -1
    elif 4 * peak < target:
        step = 4
    elif 4 * peak < 3 * target:
        step = 1
    else:
        step = 0
    return max(0, min(127, gain + step))
