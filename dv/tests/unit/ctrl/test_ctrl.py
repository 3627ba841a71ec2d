"""Control unit tests for both builds."""

import pytest

from hm_runner import RTL, run_cocotb

HERE = __import__("pathlib").Path(__file__).resolve().parent


def sources():
    files = [RTL / "pkg" / "hm_pkg.sv", RTL / "common" / "hm_reset_sync.sv", RTL / "common" / "hm_mult.sv"]
    files += [RTL / line.strip() for line in (RTL / "ctrl" / "ctrl.f").read_text().splitlines() if line.strip()]
    files.append(HERE / "hm_ctrl_tb.sv")
    return files


@pytest.mark.parametrize("small", [0, 1], ids=["large", "small"])
def test_ctrl(small):
    print(f"building the control unit harness, small build {small}", flush=True)
    run_cocotb(
        area=f"ctrl/{'small' if small else 'large'}",
        toplevel="hm_ctrl_tb",
        sources=sources(),
        test_module="ctrl_tb",
        parameters={"Small": small},
        extra_env={"HM_CTRL_SMALL": str(small)},
    )
