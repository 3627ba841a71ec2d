"""Reference of the derotator, written from the derotator specification."""

import math

PHASE_MOD = 1 << 32
TIME_MOD = 1 << 24
LATENCY = 11


def sine_table():
    return [int(math.floor(8192 * math.sin(math.pi * i / 2048) + 0.5)) for i in range(1025)]


TABLE = sine_table()


def saturate(value, bits):
    top = (1 << (bits - 1)) - 1
    return max(-top - 1, min(top, value))


def rotate(re, im, phase):
    """Derotate one sample by the 32-bit phase, as the sine table and multiplier do."""
    index = ((phase + (1 << 19)) >> 20) & 4095
    k = index & 1023
    quadrant = index >> 10
    near, far = TABLE[k], TABLE[1024 - k]
    cos, sin = [(far, near), (-near, far), (-far, -near), (near, -far)][quadrant]
    out_re = saturate((re * cos + im * sin + (1 << 11)) >> 12, 14)
    out_im = saturate((im * cos - re * sin + (1 << 11)) >> 12, 14)
    return out_re, out_im


def to_signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


class Context:
    def __init__(self):
        self.loaded = False
        self.burst = 0
        self.freq = 0
        self.pending = []
        self.phase = 0
        self.time = 0


class NcoModel:
    """Two contexts, updated in cycle order: a frame start before an update of the same cycle.

    An update waits in its context until the data frame of its burst whose symbol it names
    starts, and a load drops whatever is still waiting. Symbols below 3 are ones past 1023
    that wrapped, and are ignored.
    """

    def __init__(self):
        self.contexts = [Context(), Context()]

    def start(self, desc):
        """Return (start phase, frequency word) for a frame and rebase its context."""
        ctx = self.contexts[desc["replay"]]
        load = desc["kind"] == 0 or not ctx.loaded or desc["burst_id"] != ctx.burst
        if load:
            ctx.loaded = True
            ctx.burst = desc["burst_id"]
            ctx.freq = desc["freq"] % PHASE_MOD
            ctx.pending = []
            phase = 0
        else:
            elapsed = (desc["first_time"] - ctx.time) % TIME_MOD
            phase = (ctx.phase + ctx.freq * elapsed) % PHASE_MOD
            if desc["kind"] == 2 and ctx.pending:
                symbol, delta = ctx.pending[0]
                assert desc["symbol"] <= symbol, f"update for symbol {symbol} overtaken by {desc['symbol']}"
                if symbol == desc["symbol"]:
                    ctx.freq = (ctx.freq + delta) % PHASE_MOD
                    ctx.pending.pop(0)
        ctx.phase = phase
        ctx.time = desc["first_time"]
        return phase, ctx.freq

    def update(self, upd):
        ctx = self.contexts[upd["replay"]]
        if ctx.loaded and upd["burst_id"] == ctx.burst and upd["symbol"] >= 3:
            assert len(ctx.pending) < 2, "more than two updates pending"
            ctx.pending.append((upd["symbol"], upd["delta"] % PHASE_MOD))

    def frame(self, start, beats):
        """Expected derotated beats and descriptor frequency of one frame from its start."""
        phase, freq = start
        out = []
        previous = None
        for beat in beats:
            if previous is not None and beat["antenna"] <= previous:
                phase = (phase + freq) % PHASE_MOD
            previous = beat["antenna"]
            re, im = rotate(beat["re"], beat["im"], phase)
            out.append(dict(first=beat["first"], last=beat["last"], antenna=beat["antenna"], re=re, im=im))
        return out, to_signed(freq, 32)
