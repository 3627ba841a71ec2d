"""Packing of the hm_pkg structs that the front-end tests drive and read."""


class Struct:
    """A packed struct, fields listed from the most significant one down."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width for _, width, _ in fields)
        self.width = offset
        for name, width, is_signed in fields:
            offset -= width
            self.fields.append((name, width, is_signed, offset))

    def pack(self, **values):
        word = 0
        for name, width, _, offset in self.fields:
            word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << offset
        return word

    def unpack(self, word):
        values = {}
        for name, width, is_signed, offset in self.fields:
            value = (word >> offset) & ((1 << width) - 1)
            if is_signed and value >> (width - 1):
                value -= 1 << width
            values[name] = value
        return values


SAMPLE = Struct(
    ("antenna", 2, False),
    ("time_index", 24, False),
    ("vector_last", 1, False),
    ("clipped", 1, False),
    ("substituted", 1, False),
    ("re", 12, True),
    ("im", 12, True),
)

CANDIDATE = Struct(("coarse_start", 24, False), ("peak_metric", 16, False))

BEAT = Struct(
    ("first", 1, False),
    ("last", 1, False),
    ("antenna", 2, False),
    ("re", 12, True),
    ("im", 12, True),
)

ROT = Struct(
    ("first", 1, False),
    ("last", 1, False),
    ("antenna", 2, False),
    ("re", 14, True),
    ("im", 14, True),
)

DESC = Struct(
    ("replay", 1, False),
    ("burst_id", 8, False),
    ("slot", 2, False),
    ("kind", 2, False),
    ("symbol", 10, False),
    ("last_symbol", 1, False),
    ("emit", 1, False),
    ("abort", 1, False),
    ("fallback", 1, False),
    ("ant_frame", 4, False),
    ("ant_use", 4, False),
    ("exponent", 16, False),
    ("first_time", 24, False),
    ("freq", 32, True),
)

UPDATE = Struct(("replay", 1, False), ("burst_id", 8, False), ("symbol", 10, False), ("delta", 32, True))

CFG = Struct(
    ("tag", 8, False),
    ("fft_log2", 4, False),
    ("cp_len", 10, False),
    ("sample_period", 7, False),
    ("ant_mask", 4, False),
    ("occ_half", 10, False),
    ("pilot_pairs", 5, False),
    ("pilot_bin", 16 * 11, False),
    ("modulation", 3, False),
    ("num_symbols", 10, False),
    ("track_period", 4, False),
    ("block_mode", 1, False),
    ("smooth_span", 3, False),
    ("acq_window", 5, False),
    ("det_threshold", 16, False),
    ("det_plateau", 8, False),
)

KIND_CES1 = 0
KIND_CES2 = 1
KIND_DATA = 2


def pack_slots(configs):
    """Pack four configuration dicts into hm_cfg_slots_t, slot 0 lowest."""
    word = 0
    for index, config in enumerate(configs):
        word |= CFG.pack(**config) << (index * CFG.width)
    return word
