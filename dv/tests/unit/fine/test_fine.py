"""Directed tests of the fine offset estimator."""

import pytest

from hm_runner import RTL, read_filelist, run_cocotb


@pytest.mark.parametrize("testcase", ["test_mse_20db", "test_edges_and_masks", "test_abort", "test_full_scale_2048", "test_random_pairs"])
def test_fine(testcase):
    run_cocotb(
        area="backfix/fine",
        toplevel="hm_fine",
        sources=[RTL / "pkg" / "hm_pkg.sv", *read_filelist("common.f"), *read_filelist("fine/fine.f")],
        test_module="fine_tb",
        testcase=testcase,
    )
