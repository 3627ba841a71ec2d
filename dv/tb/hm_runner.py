"""Build and run one cocotb testbench on Verilator."""

import fcntl
import os
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("HM_RTL_ROOT", ROOT / "rtl"))
BUILD = Path(os.environ.get("HM_BUILD_ROOT", ROOT / "build"))


def read_filelist(name):
    """Return the sources listed in rtl/<name>, paths relative to rtl/."""
    sources = []
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line and not line.startswith("+") and not line.startswith("-"):
            sources.append(RTL / line)
    return sources


def read_defines(name):
    """Return the +define+ macros of rtl/<name> as a dict."""
    defines = {}
    for line in (RTL / name).read_text().splitlines():
        line = line.split("//")[0].strip()
        if line.startswith("+define+"):
            for item in line[len("+define+"):].split("+"):
                key, _, value = item.partition("=")
                defines[key] = value or 1
    return defines


def run_cocotb(
    area,
    toplevel,
    sources,
    test_module,
    parameters=None,
    defines=None,
    testcase=None,
    seed=1,
    build_args=(),
    plusargs=(),
    extra_env=None,
    test_dir=None,
):
    """Build `toplevel` into build/<area>/ and run the cocotb module on it.

    Fails the calling pytest test when any cocotb test fails or the
    simulator dies before writing its results.
    """
    build_dir = BUILD / area
    runner = get_runner("verilator")
    threads = os.environ.get("HM_VERILATOR_JOBS", "2")
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(threads)

    # Build one area at a time, because several pytest workers can share it
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=[Path(s) for s in sources],
            includes=[RTL / "pkg"],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=[
                "--assert",
                "--x-assign",
                "unique",
                "--x-initial",
                "unique",
                "-Wno-fatal",
                "--timescale",
                "1ns/1ps",
                "-j",
                threads,
                *build_args,
            ],
            build_dir=build_dir,
            always=False,
        )
    results = runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        testcase=testcase,
        seed=seed,
        build_dir=build_dir,
        test_dir=test_dir or build_dir,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs],
        extra_env=extra_env or {},
    )
    total, failed = get_results(Path(results))
    assert total > 0, f"no cocotb test ran in {test_module}"
    assert failed == 0, f"{failed} of {total} cocotb tests failed in {test_module}"
