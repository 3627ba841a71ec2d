"""Build hm_ingress in its AXI4-Stream bench and run the directed tests."""

from pathlib import Path

from hm_runner import RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent
SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    *read_filelist("ingress/ingress.f"),
    HERE / "hm_ingress_tb_wrap.sv",
]


def test_ingress():
    run_cocotb(
        area="front2/ingress",
        toplevel="hm_ingress_tb_wrap",
        sources=SOURCES,
        test_module="ingress_tb",
    )
