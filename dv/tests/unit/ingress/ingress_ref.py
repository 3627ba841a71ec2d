"""Reference of the ingress conditioning, written from the ingress specification."""


def saturate(value, bits=12):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


class DcModel:
    """DC removal of one antenna, both components."""

    def __init__(self):
        self.state = [0, 0]

    def step(self, re, im, update=True):
        out = []
        for index, x in enumerate((re, im)):
            d = self.state[index]
            out.append(saturate(x - ((d + 2048) >> 12)))
            if update:
                self.state[index] = d + (((x << 12) - d) >> 10)
        return tuple(out)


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
