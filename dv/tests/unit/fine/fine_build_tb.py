"""Port widths of hm_fine against the build of its define."""

import os

import cocotb


@cocotb.test()
async def antenna_ports(dut):
    expected = int(os.environ["HM_ANTENNAS"])
    width = len(dut.pair_valid_i)
    dut._log.info(f"pair_valid_i has {width} bits, {expected} expected")
    assert width == expected, f"hm_fine took {width} antennas, the build has {expected}"
