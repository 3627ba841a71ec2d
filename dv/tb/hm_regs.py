"""Register access helpers for the hm_top APB slave."""

from cocotb.triggers import ClockCycles

from hm_model import airif

ID_VALUE = 0x484D0100

ADDRESS = {
    "ID": 0x000,
    "BUILD": 0x004,
    "CTRL": 0x008,
    "STATUS": 0x00C,
    "IRQ_STATUS": 0x010,
    "IRQ_ENABLE": 0x014,
    "REPLAY_STATUS": 0x018,
    "AGC": 0x020,
    "DROP": 0x024,
    "BURST_TIMEOUT": 0x028,
    "REPLAY_TIMEOUT": 0x02C,
    "ACQ_LOCK": 0x030,
    "CFG_TAG": 0x040,
    "CFG_FFT": 0x044,
    "CFG_ANT": 0x048,
    "CFG_BAND": 0x04C,
    "CFG_MOD": 0x050,
    "CFG_SYMBOLS": 0x054,
    "CFG_ACQ": 0x058,
    "CFG_DET": 0x05C,
    "CNT_BURSTS": 0x100,
    "CNT_FALSE_ALARMS": 0x104,
    "CNT_MISSING_LOCKS": 0x108,
    "CNT_ABORTS": 0x10C,
    "CNT_DROPPED_SYMBOLS": 0x110,
    "CNT_ANT_DROPS": 0x114,
    "CNT_OVERFLOWS": 0x118,
    "CNT_REJECTS": 0x11C,
    "CNT_CLIPS0": 0x120,
    "CNT_CLIPS1": 0x124,
    "CNT_CLIPS2": 0x128,
    "CNT_CLIPS3": 0x12C,
    "CNT_REPLAY_TIMEOUTS": 0x130,
    "CNT_COHERENCE_FAILS": 0x134,
    "CNT_CHEST_ERRORS": 0x138,
    "LB_ID": 0x140,
    "LB_START": 0x144,
    "LB_COARSE": 0x148,
    "LB_FREQ": 0x14C,
    "LB_RESULT": 0x150,
    "ANT_POWER0": 0x160,
    "ANT_POWER1": 0x164,
    "ANT_POWER2": 0x168,
    "ANT_POWER3": 0x16C,
}
PILOT_BASE = 0x080
READ_ONLY = ("ID", "BUILD", "STATUS", "REPLAY_STATUS", *[n for n in ADDRESS if n.startswith(("CNT_", "LB_", "ANT_POWER"))])

# Shadow fields as register, lsb, width
SHADOW = {
    "tag": ("CFG_TAG", 0, 8),
    "fft_log2": ("CFG_FFT", 0, 4),
    "cp_len": ("CFG_FFT", 16, 10),
    "sample_period": ("CFG_ANT", 0, 7),
    "ant_mask": ("CFG_ANT", 8, 4),
    "occ_half": ("CFG_BAND", 0, 10),
    "pilot_pairs": ("CFG_BAND", 16, 5),
    "modulation": ("CFG_MOD", 0, 3),
    "block_mode": ("CFG_MOD", 8, 1),
    "smooth_span": ("CFG_MOD", 16, 3),
    "track_period": ("CFG_MOD", 24, 4),
    "num_symbols": ("CFG_SYMBOLS", 0, 10),
    "acq_window": ("CFG_ACQ", 0, 5),
    "det_plateau": ("CFG_ACQ", 8, 8),
    "det_threshold": ("CFG_DET", 0, 16),
}

REASONS = {
    "FFT_SIZE": 1,
    "PREFIX": 2,
    "PERIOD": 3,
    "ANT_MASK": 4,
    "FFT_SLOTS": 5,
    "OCC_HALF": 6,
    "PILOT_COUNT": 7,
    "PILOT_RANGE": 8,
    "PILOT_OVERLAP": 9,
    "PILOT_SPAN": 10,
    "MODULATION": 11,
    "SYMBOLS": 12,
    "TRACK_PERIOD": 13,
    "SMOOTH_SPAN": 14,
    "ACQ_WINDOW": 15,
    "REPLAY_FIT": 16,
    "REPLAY_SLOT": 17,
    "BUSY": 18,
    "PLATEAU": 19,
    "NARROW_BAND": 20,
}

CTRL_ENABLE = 1 << 0
CTRL_COMMIT = 1 << 1
CTRL_CLEAR = 1 << 2
RESULT_APPLIED = 1
RESULT_REJECTED = 2
LB_VALID = 1 << 31


def default_config(build):
    """The shadow reset values, which every slot holds after rst_n."""
    return airif.make_config(
        tag=0,
        fft_log2=7,
        cp_len=16,
        sample_period=4,
        ant_mask=0xF if build == 0 else 0x3,
        occ_half=52,
        pilot_bin=[-43, -15, 14, 42],
        modulation=airif.QPSK,
        block_mode=0,
        smooth_span=3,
        track_period=4,
        num_symbols=16,
        acq_window=16,
        det_plateau=16,
        det_threshold=0x4000,
    )


def field(word, lsb, width):
    return (word >> lsb) & ((1 << width) - 1)


def shadow_fields(cfg):
    """Register values of every shadow field of `cfg`, pilots as 11-bit codes."""
    values = {name: int(cfg[name]) & ((1 << width) - 1) for name, (_, _, width) in SHADOW.items()}
    for i in range(airif.MAX_PILOT_PAIRS):
        bins = cfg["pilot_bin"]
        values[f"pilot{i}"] = (bins[i] & 0x7FF) if i < len(bins) else 0
    return values


def shadow_words(cfg):
    """Address and data of every shadow register write for `cfg`."""
    words = {}
    values = shadow_fields(cfg)
    for name, (register, lsb, _) in SHADOW.items():
        words[ADDRESS[register]] = words.get(ADDRESS[register], 0) | (values[name] << lsb)
    for i in range(airif.MAX_PILOT_PAIRS):
        words[PILOT_BASE + 4 * i] = values[f"pilot{i}"]
    return words


async def read(tb, name_or_address):
    address = ADDRESS[name_or_address] if isinstance(name_or_address, str) else name_or_address
    return int.from_bytes(await tb.apb.read(address), "little")


async def write(tb, name_or_address, value):
    address = ADDRESS[name_or_address] if isinstance(name_or_address, str) else name_or_address
    await tb.apb.write(address, value & 0xFFFFFFFF)


async def expect_slverr(tb, address, write_access=False):
    if write_access:
        await tb.apb.write(address, 0xFFFFFFFF, error_expected=True)
    else:
        await tb.apb.read(address, error_expected=True)


async def write_shadow(tb, cfg):
    for address, value in shadow_words(cfg).items():
        await write(tb, address, value)


async def read_shadow(tb):
    """Decode the shadow registers back into configuration fields."""
    words = {}
    for register in {r for r, _, _ in SHADOW.values()}:
        words[register] = await read(tb, register)
    out = {name: field(words[reg], lsb, width) for name, (reg, lsb, width) in SHADOW.items()}
    for i in range(airif.MAX_PILOT_PAIRS):
        out[f"pilot{i}"] = await read(tb, PILOT_BASE + 4 * i)
    return out


async def commit_result(tb, timeout=200_000):
    """Poll STATUS until the commit is applied or rejected; return 0 or the reason code."""
    for _ in range(timeout // 16):
        status = await read(tb, "STATUS")
        if not field(status, 0, 1):
            result = field(status, 2, 2)
            if result == RESULT_REJECTED:
                return field(status, 4, 5)
            if result == RESULT_APPLIED:
                return 0
        await ClockCycles(tb.dut.clk, 16)
    raise TimeoutError("commit neither applied nor rejected")


async def configure(tb, cfg, wait=True):
    """Write and commit `cfg` with ENABLE set; return 0 when applied, else the reason code."""
    tb.log.info("commit tag 0x%02x N=%d CP=%d %s S=%d", cfg["tag"], airif.fft_size(cfg), cfg["cp_len"],
                airif.MODULATION_NAMES.get(cfg["modulation"], cfg["modulation"]), cfg["num_symbols"])
    await write_shadow(tb, cfg)
    await write(tb, "CTRL", CTRL_ENABLE | CTRL_COMMIT)
    await ClockCycles(tb.dut.clk, 8)
    status = None
    if not wait:
        word = await read(tb, "STATUS")
        if field(word, 2, 2) == RESULT_REJECTED and not field(word, 0, 1):
            status = field(word, 4, 5)
    if status is None:
        status = await commit_result(tb)
    if status == 0:
        tb.applied(cfg)
    return status


async def sequencer_busy_cycle(tb, limit):
    """Clock (tb.cycle) at which a back-to-back STATUS poll first sees SEQ_STATE leave idle."""
    end = tb.cycle + limit
    while tb.cycle < end:
        status = await read(tb, "STATUS")
        if field(status, 16, 3) != 0:
            return tb.cycle
    return None


async def commit_at(tb, cycle, lead):
    """Write CTRL.COMMIT so that its access phase ends at clock `cycle`; return the clock it ended at.

    `lead` is the number of clocks from the call of the write to that edge.
    """
    tb.model_unknown("a commit lands at a chosen cycle inside the stream")
    wait = cycle - lead - tb.cycle
    if wait > 0:
        await ClockCycles(tb.dut.clk, wait)
    count = len(tb.commit_cycles)
    await write(tb, "CTRL", CTRL_ENABLE | CTRL_COMMIT)

    # The write returns before the edge that ends its access phase
    await ClockCycles(tb.dut.clk, 4)
    return tb.commit_cycles[count] if len(tb.commit_cycles) > count else None


async def read_burst_stats(tb, timeout=200_000):
    """Last-burst registers and the lock counters, decoded, once the burst admitted last has closed."""
    missing = await read(tb, "CNT_MISSING_LOCKS")
    bursts = await read(tb, "CNT_BURSTS")
    previous = getattr(tb, "_last_counts", (0, 0))
    tb._last_counts = (bursts, missing)
    locked = bursts > previous[0]

    # Wait for the burst to close, since LB_* change only then; after a missing lock they keep the burst before
    ident = await read(tb, "LB_ID")
    if locked:
        want = (bursts - 1) & 0xFF
        waited = 0
        while not (ident & LB_VALID and field(ident, 0, 8) == want):
            if waited >= timeout:
                raise TimeoutError(f"LB_ID 0x{ident:08x} after {timeout} clocks, burst {want} has not closed")
            await ClockCycles(tb.dut.clk, 32)
            waited += 32
            ident = await read(tb, "LB_ID")

    start = await read(tb, "LB_START")
    coarse = await read(tb, "LB_COARSE")
    freq = await read(tb, "LB_FREQ")
    result = await read(tb, "LB_RESULT")
    return {
        "id": field(ident, 0, 8),
        "locked": locked,
        "start": start,
        "coarse": coarse - (1 << 32) if coarse >> 31 else coarse,
        "freq": freq - (1 << 32) if freq >> 31 else freq,
        "symbols": field(result, 0, 10),
        "cause": field(result, 16, 3),
        "done": field(result, 21, 1),
        "missing_delta": missing - previous[1],
    }


async def check_reset_values(tb, build):
    """Every register reads its documented reset value."""
    expected = {
        "ID": ID_VALUE,
        "BUILD": (4 | 11 << 4 | 14 << 8 | 12 << 16) if build == 0 else (2 | 9 << 4 | 12 << 8 | 10 << 16),
        "CTRL": 0,
        "STATUS": 0,
        "IRQ_STATUS": 0,
        "IRQ_ENABLE": 0,
        "AGC": 0x1000 | 1 << 16 | 1 << 31,
        "DROP": 256 | 8 << 16,
        "BURST_TIMEOUT": 65536,
        "REPLAY_TIMEOUT": 65536,
        "ACQ_LOCK": 0x4000,
        "REPLAY_STATUS": 16384 if build == 0 else 4096,
    }
    for address, value in shadow_words(default_config(build)).items():
        expected[address] = value
    for name in ADDRESS:
        if name.startswith(("CNT_", "LB_")):
            expected[name] = 0
    for name, value in expected.items():
        got = await read(tb, name)
        label = name if isinstance(name, str) else f"0x{name:03x}"
        assert got == value, f"{label} resets to 0x{got:08x}, expected 0x{value:08x}"
    for name in READ_ONLY:
        await expect_slverr(tb, ADDRESS[name], write_access=True)


def unmapped_addresses():
    """A sample of addresses outside the map, misaligned ones included."""
    return [0x001, 0x002, 0x01A, 0x01C, 0x034, 0x060, 0x07C, 0x0C0, 0x136, 0x13C, 0x154, 0x170, 0x200, 0x7FC, 0xFFC]
