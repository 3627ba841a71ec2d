"""Build hm_ingress in its AXI4-Stream bench, run the directed tests and the DC residue runs."""

from pathlib import Path

import pytest

from dc_residue import run_case
from hm_runner import RTL, read_filelist, run_cocotb
from ingress_ref import DC_FRACTION, DC_SHIFT

HERE = Path(__file__).resolve().parent
SOURCES = [
    RTL / "pkg" / "hm_pkg.sv",
    *read_filelist("common.f"),
    *read_filelist("ingress/ingress.f"),
    HERE / "hm_ingress_tb_wrap.sv",
]


def test_ingress():
    run_cocotb(
        area="front3/ingress",
        toplevel="hm_ingress_tb_wrap",
        sources=SOURCES,
        test_module="ingress_tb",
    )


def test_ctrl_drops():
    run_cocotb(
        area="front3/ctrl_drops",
        toplevel="hm_ctrl_drops_tb_wrap",
        sources=[RTL / "pkg" / "hm_pkg.sv", RTL / "ctrl" / "hm_ctrl_drops.sv", HERE / "hm_ctrl_drops_tb_wrap.sv"],
        test_module="drops_tb",
    )


@pytest.mark.parametrize("epsilon", [10.3, -37.5])
def test_dc_residue(epsilon):
    """At N = 512, 30 dB and 64-QAM the DC remover costs under 0.2 dB of EVM and no bit error."""
    result = run_case(512, epsilon, 30.0, bursts=2, seed=11, shift=DC_SHIFT, fraction=DC_FRACTION, freeze_lag=24)
    (evm_off, errors_off), (evm_dc, errors_dc) = result["off"], result["dc"]
    print(f"epsilon {epsilon}: EVM {evm_off:.2f} dB without DC removal, {evm_dc:.2f} dB with it, "
          f"{errors_dc} bit errors")
    assert evm_dc - evm_off < 0.2
    assert errors_dc == errors_off == 0


def test_dc_residue_detects_fast_loop():
    """The same run with a 1,024-sample loop shows the loss, so the check above can fail."""
    result = run_case(512, 10.3, 30.0, bursts=2, seed=11, shift=10, fraction=12, freeze_lag=24)
    cost = result["dc"][0] - result["off"][0]
    print(f"1,024-sample loop at epsilon 10.3: {cost:.2f} dB EVM cost, {result['dc'][1]} bit errors")
    assert cost > 1.0
