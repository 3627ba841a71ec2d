"""Reset synchronizer tests in both modes."""

import pytest

from hm_runner import RTL, run_cocotb

SOURCES = [RTL / "pkg" / "hm_pkg.sv", RTL / "common" / "hm_reset_sync.sv"]


@pytest.mark.parametrize("sync_assert", [0, 1])
def test_reset_sync(sync_assert):
    print(f"hm_reset_sync, SyncAssert {sync_assert}", flush=True)
    run_cocotb(
        area=f"common/reset_sync_{sync_assert}",
        toplevel="hm_reset_sync",
        sources=SOURCES,
        test_module="reset_sync_tb",
        parameters={"SyncAssert": sync_assert},
        extra_env={"HM_SYNC_ASSERT": str(sync_assert)},
    )
