"""Reference of the demapper arithmetic and record format."""

import math

SCALE = {0: 65536, 1: 46341, 2: 20724, 3: 10112, 4: 5026}
THRESHOLDS = {0: [], 1: [], 2: [2591], 3: [2528, 1264], 4: [2513, 1257, 628]}
AXIS_BITS = {0: 1, 1: 1, 2: 2, 3: 3, 4: 4}
BITS = {0: 1, 1: 2, 2: 4, 3: 6, 4: 8}
LLR_MAX = 31


def axis_metrics(value, modulation):
    metrics = [value]
    for limit in THRESHOLDS[modulation]:
        metrics.append(abs(metrics[-1]) - limit)
    return metrics


def llrs(x_re, x_im, reliability, modulation, frac_bits=1):
    """Lane values of one data beat, lane 0 first."""
    gain = (reliability * SCALE[modulation] + 128) >> 8
    if modulation == 0:
        metrics = [x_re]
    else:
        metrics = axis_metrics(x_re, modulation) + axis_metrics(x_im, modulation)
    shift = 22 - frac_bits
    lanes = []
    for metric in metrics:
        value = (metric * gain + (1 << (shift - 1))) >> shift
        lanes.append(max(-LLR_MAX, min(LLR_MAX, value)))
    return lanes + [0] * (8 - len(lanes))


def pack_lanes(lanes):
    word = 0
    for j, value in enumerate(lanes):
        word |= (value & 0x3F) << (6 * j)
    return word


def header_word(burst_id, symbol, tag, snr, first, last, aborted, fallback, ant_drop):
    word = burst_id | (symbol << 8) | (tag << 18) | (snr << 26)
    word |= (first << 34) | (last << 35) | (aborted << 36) | (fallback << 37) | (ant_drop << 38)
    word |= (aborted & first) << 39
    return word


def float_llrs(x_re, x_im, reliability, modulation):
    """Exact max-log LLRs in nats for x in Q3.12 and r with 4 fraction bits."""
    d = reliability / 16.0
    axis_levels = 1 << AXIS_BITS[modulation]
    scale = {0: 1.0, 1: 1 / math.sqrt(2), 2: 1 / math.sqrt(10), 3: 1 / math.sqrt(42), 4: 1 / math.sqrt(170)}[modulation]
    result = []
    axes = [x_re / 4096.0] if modulation == 0 else [x_re / 4096.0, x_im / 4096.0]
    for value in axes:
        bits = AXIS_BITS[modulation]
        for j in range(bits):
            best = {0: math.inf, 1: math.inf}
            for i in range(axis_levels):
                gray = i ^ (i >> 1)
                bit = (gray >> (bits - 1 - j)) & 1
                level = (axis_levels - 1 - 2 * i) * scale
                best[bit] = min(best[bit], (value - level) ** 2)
            result.append(d * (best[1] - best[0]))
    return result


def rec_word(header=0, last=0, burst_id=0, symbol=0, tag=0, snr=0, flags=(0, 0, 0, 0, 0),
             modulation=0, re=0, im=0, reliability=0):
    """Pack hm_eq_rec_t, first field at the top."""
    fields = [
        (header, 1), (last, 1), (burst_id, 8), (symbol, 10), (tag, 8), (snr, 8),
        (flags[0], 1), (flags[1], 1), (flags[2], 1), (flags[3], 1), (flags[4], 1),
        (modulation, 3), (re & 0xFFFF, 16), (im & 0xFFFF, 16), (reliability, 16),
    ]
    word = 0
    for value, width in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word
