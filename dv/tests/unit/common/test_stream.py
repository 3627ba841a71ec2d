"""FIFO and skid buffer tests."""

from pathlib import Path

import pytest

from hm_runner import RTL, read_filelist, run_cocotb

HERE = Path(__file__).resolve().parent


def stream_sources(wrapper):
    return [RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), HERE / wrapper]


@pytest.mark.parametrize("depth", [1, 3, 4])
def test_fifo(depth):
    print(f"hm_fifo, Depth {depth}", flush=True)
    run_cocotb(
        area=f"common/fifo_d{depth}",
        toplevel="hm_fifo_tb_wrap",
        sources=stream_sources("hm_fifo_tb_wrap.sv"),
        test_module="stream_tb",
        parameters={"Width": 16, "Depth": depth},
        extra_env={"HM_STREAM_DEPTH": str(depth)},
    )


def test_skid():
    print("hm_skid", flush=True)
    run_cocotb(
        area="common/skid",
        toplevel="hm_skid_tb_wrap",
        sources=stream_sources("hm_skid_tb_wrap.sv"),
        test_module="stream_tb",
        parameters={"Width": 16},
    )
