"""Three-multiplier twiddle product tests."""

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f")]
WIDTHS = {"DataWidth": 12, "CoefWidth": 14, "PairWidth": 15, "Shift": 11}


def test_twiddle_mult():
    print("hm_twiddle_mult 12 x 14, Shift 11", flush=True)
    run_cocotb(
        area="common/twiddle_mult",
        toplevel="hm_twiddle_mult",
        sources=SOURCES,
        test_module="twiddle_mult_tb",
        parameters=WIDTHS,
        extra_env={f"HM_{name.upper()}": str(value) for name, value in WIDTHS.items()},
    )
