"""Pilot tracker tests."""

from hm_runner import RTL, read_filelist, run_cocotb

SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    RTL / "chest" / "hm_chest_pkg.sv",
    RTL / "chest" / "hm_phasor.sv",
    *read_filelist("track/track.f"),
]


def test_track():
    print("hm_track", flush=True)
    run_cocotb(
        area="snr/track",
        toplevel="hm_track",
        sources=SOURCES,
        test_module="track_tb",
    )
