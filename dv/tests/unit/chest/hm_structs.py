"""Bit layout of the hm_pkg structs used by the estimator and tracker tests."""

MAX_ANTENNAS = 4
NUM_SLOTS = 4
MAX_PILOT_PAIRS = 16


class Struct:
    """A packed struct, fields listed from the most significant one down."""

    def __init__(self, *fields):
        self.fields = []
        offset = sum(width for _, width in fields)
        self.width = offset
        for name, width in fields:
            offset -= width
            self.fields.append((name, width, offset))

    def pack(self, **values):
        word = 0
        for name, width, offset in self.fields:
            word |= (int(values.get(name, 0)) & ((1 << width) - 1)) << offset
        return word

    def unpack(self, word, signed=()):
        values = {}
        for name, width, offset in self.fields:
            value = (word >> offset) & ((1 << width) - 1)
            if name in signed and value >> (width - 1):
                value -= 1 << width
            values[name] = value
        return values


CFG = Struct(
    ("tag", 8),
    ("fft_log2", 4),
    ("cp_len", 10),
    ("sample_period", 7),
    ("ant_mask", 4),
    ("occ_half", 10),
    ("pilot_pairs", 5),
    ("pilot_bin", 11 * MAX_PILOT_PAIRS),
    ("modulation", 3),
    ("num_symbols", 10),
    ("track_period", 4),
    ("block_mode", 1),
    ("smooth_span", 3),
    ("acq_window", 5),
    ("det_threshold", 16),
    ("det_plateau", 8),
)

BIN = Struct(
    ("first", 1),
    ("last", 1),
    ("bin", 11),
    ("antenna", 2),
    ("re", 18),
    ("im", 18),
)

DESC = Struct(
    ("replay", 1),
    ("burst_id", 8),
    ("slot", 2),
    ("kind", 2),
    ("symbol", 10),
    ("last_symbol", 1),
    ("emit", 1),
    ("abort", 1),
    ("fallback", 1),
    ("ant_frame", 4),
    ("ant_use", 4),
    ("exponent", 4 * MAX_ANTENNAS),
    ("first_time", 24),
    ("freq", 32),
)

CUT = Struct(
    ("replay", 1),
    ("burst_id", 8),
    ("last_valid", 10),
    ("none_valid", 1),
)

PILOT = Struct(
    ("first", 1),
    ("last", 1),
    ("pair", 5),
    ("lower_re", 16),
    ("lower_im", 16),
    ("upper_re", 16),
    ("upper_im", 16),
)

CORR = Struct(
    ("replay", 1),
    ("burst_id", 8),
    ("symbol", 10),
    ("cpe_cos", 16),
    ("cpe_sin", 16),
    ("slope", 16),
    ("snr", 8),
)

KIND_CES1 = 0
KIND_CES2 = 1
KIND_DATA = 2


def pack_exponents(exponents):
    """Exponent field, antenna 0 in the lowest nibble."""
    word = 0
    for antenna, value in enumerate(exponents):
        word |= (value & 0xF) << (4 * antenna)
    return word


def pack_slots(configs):
    """hm_cfg_slots_t from a list of four field dictionaries, slot 0 lowest."""
    word = 0
    for slot, fields in enumerate(configs):
        word |= CFG.pack(**fields) << (CFG.width * slot)
    return word
