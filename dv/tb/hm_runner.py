"""Build and run one cocotb testbench on Verilator."""

import fcntl
import os
import re
import resource
import shutil
import time
from pathlib import Path

from cocotb_tools.check_results import get_results
import cocotb_tools.runner
from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("HM_RTL_ROOT", ROOT / "rtl"))
BUILD = Path(os.environ.get("HM_BUILD_ROOT", ROOT / "build"))
COVERAGE = os.environ.get("HM_COVERAGE") == "1"
COVERAGE_DATA = BUILD / "coverage" / "data"
CPU_LOG = BUILD / "cpu_seconds.csv"

# Bind files added to every top-level build
TOP_LEVEL = "hm_tb_top"
SVA_LIST = ROOT / "dv" / "sva" / "top.f"
COVER_LIST = ROOT / "dv" / "coverage" / "top.f"

COMMON_ARGS = [
    "--assert",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-Wno-fatal",
    "--timescale",
    "1ns/1ps",
]
# Split the coverage build into small functions and files. Verilator
# otherwise writes functions of over 10,000 lines for hm_tb_top (more with
# the coverage counters), and GCC at -Os spends minutes on each of them.
COVERAGE_ARGS = [
    "--coverage-line",
    "--coverage-user",
    "--output-split-cfuncs",
    "1000",
    "--output-groups",
    "0",
]

# Cache the C++ objects across builds, because every build area compiles
# the same Verilator runtime and cocotb harness. The cache stays in the
# repository's own build folder, so that mutant copies share it.
if shutil.which("ccache") and "OBJCACHE" not in os.environ:
    os.environ["OBJCACHE"] = "ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))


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


def read_bind_list(path):
    """Return the files of a bind list, one path per line relative to the repository root."""
    files = []
    for line in path.read_text().splitlines():
        line = line.split("#")[0].split("//")[0].strip()
        if not line:
            continue
        source = ROOT / line
        if not source.is_file():
            raise FileNotFoundError(f"{path} lists {line}, which is not in the tree")
        files.append(source)
    return files


def bind_sources(toplevel):
    """Assertion and cover-point bind files that a build of `toplevel` takes."""
    if toplevel != TOP_LEVEL:
        return []
    files = read_bind_list(SVA_LIST) if SVA_LIST.exists() else []
    if COVERAGE:
        files += read_bind_list(COVER_LIST)
    return files


def child_cpu_seconds():
    """User and system time of the finished child processes of this process."""
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    return usage.ru_utime + usage.ru_stime


def log_cpu(name, area, step, wall, cpu):
    """Append one build or run to build/cpu_seconds.csv, shared by every pytest worker."""
    CPU_LOG.parent.mkdir(parents=True, exist_ok=True)
    with open(CPU_LOG, "a") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        if handle.tell() == 0:
            handle.write("test,area,step,wall_seconds,cpu_seconds\n")
        handle.write(f"{name},{area},{step},{wall:.1f},{cpu:.1f}\n")


def current_test_name():
    """The running pytest test as a file name, or None outside pytest."""
    current = os.environ.get("PYTEST_CURRENT_TEST")
    if not current:
        return None
    node = current.rsplit(" ", 1)[0].split("/")[-1]
    return re.sub(r"[^A-Za-z0-9_.=-]+", "_", node).strip("_")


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
    binds=True,
):
    """Build `toplevel` into build/<area>/ and run the cocotb module on it.

    Every test that names the same area reuses its build. Fails the calling
    pytest test when any cocotb test fails or the simulator dies before
    writing its results. A gate-level build passes binds=False, because the
    assertion binds name RTL modules and signals.
    """
    if COVERAGE:
        area = f"cov/{area}"
    build_dir = BUILD / area
    runner = get_runner("verilator")
    threads = os.environ.get("HM_VERILATOR_JOBS", "2")
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(threads)
    name = current_test_name() or f"{test_module}_{seed}"

    # Build one area at a time, because several pytest workers can share it
    build_dir.mkdir(parents=True, exist_ok=True)
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        started = time.monotonic()
        cpu_started = child_cpu_seconds()
        runner.build(
            sources=[Path(s) for s in sources] + (bind_sources(toplevel) if binds else []),
            includes=[RTL / "pkg"],
            hdl_toplevel=toplevel,
            parameters=parameters or {},
            defines=defines or {},
            build_args=[
                *COMMON_ARGS,
                *(COVERAGE_ARGS if COVERAGE else []),
                # Verilate on one thread. Verilator 5.052 crashed now and then with a
                # segmentation fault while verilating on two threads under load.
                "--verilate-jobs",
                "1",
                "--build-jobs",
                threads,
                *build_args,
            ],
            build_dir=build_dir,
            always=False,
        )
        wall = time.monotonic() - started
        print(f"{name}: build {area} ready after {wall:.0f} s", flush=True)
        log_cpu(name, area, "build", wall, child_cpu_seconds() - cpu_started)

    # Give each pytest test its own run folder unless the caller names one
    run_dir = Path(test_dir) if test_dir else build_dir / "runs" / name
    run_dir.mkdir(parents=True, exist_ok=True)
    run_plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}", *plusargs]
    if COVERAGE:
        COVERAGE_DATA.mkdir(parents=True, exist_ok=True)
        data = COVERAGE_DATA / f"{name}.dat"
        count = 1
        while data.exists() or data.with_suffix(".run").exists():
            count += 1
            data = COVERAGE_DATA / f"{name}_{count}.dat"
        run_plusargs.append(f"+verilator+coverage+file+{data}")

        # Mark the run, so that the report can tell a simulation that wrote no data
        data.with_suffix(".run").touch()

    # Hold the run folder, because two tests may name the same one
    with open(run_dir / ".lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        started = time.monotonic()
        cpu_started = child_cpu_seconds()
        results = runner.test(
            test_module=test_module,
            hdl_toplevel=toplevel,
            testcase=testcase,
            seed=seed,
            build_dir=build_dir,
            test_dir=run_dir,
            plusargs=run_plusargs,
            extra_env=extra_env or {},
        )
        wall = time.monotonic() - started
        log_cpu(name, area, "run", wall, child_cpu_seconds() - cpu_started)
        total, failed = get_results(Path(results))
        print(f"{name}: {total} cocotb tests in {wall:.0f} s", flush=True)
    assert total > 0, f"no cocotb test ran in {test_module}"
    assert failed == 0, f"{failed} of {total} cocotb tests failed in {test_module}"
