"""Top-level smoke burst on a synthesized netlist in Verilator."""

import argparse
import sys
import time
from pathlib import Path

SYN = Path(__file__).resolve().parents[1]
ROOT = SYN.parent
for folder in ("dv/tb", "dv/model", "dv/tests/top"):
    sys.path.insert(0, str(ROOT / folder))

from hm_runner import RTL, read_filelist, run_cocotb  # noqa: E402

BUILDS = {"large": 0, "small": 1}


def netlist_sources(args):
    """Netlist, cell models and macro models, with the RTL of every other unit when one unit is swapped."""
    models = sorted(args.sram_models.glob("RM_IHPSG13_*.v"))
    if not models:
        sys.exit(f"gls: no SRAM models in {args.sram_models}")
    if args.top == "hm_top":
        rtl = [RTL / "pkg" / "hm_pkg.sv"]
    else:
        rtl = [path for path in read_filelist(f"hm_{args.build}.f") if path.name != f"{args.top}.sv"]
        if len(rtl) == len(read_filelist(f"hm_{args.build}.f")):
            sys.exit(f"gls: {args.top}.sv is not in rtl/hm_{args.build}.f")
    return [*rtl, args.netlist, args.cells, *models, ROOT / "dv" / "tb" / "hm_tb_top.sv"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--netlist", type=Path, required=True, help="synthesized netlist of --top")
    parser.add_argument("--top", default="hm_top", help="hm_top, or the unit whose RTL the netlist replaces")
    parser.add_argument("--cells", type=Path, required=True, help="functional cell models")
    parser.add_argument("--build", choices=BUILDS, default="small")
    parser.add_argument("--sram-models", type=Path, required=True)
    parser.add_argument("--area", default="syn/gls_smoke")
    parser.add_argument("--testcase", default="smoke_burst")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--opt", help="C++ optimization level of the build, such as -O0")
    args = parser.parse_args()

    for path in (args.netlist, args.cells):
        if not path.is_file():
            sys.exit(f"gls: no file {path}")
    sources = netlist_sources(args)

    # Keep signals private except the testbench ports. The runner marks every
    # signal public, which a gate-level netlist cannot afford in memory.
    build_args = [str(SYN / "gls" / "hm_gls.vlt"), "--no-public-flat-rw", "-Wno-lint", "-Wno-style"]

    # Override the -Os of Verilator's makefile. GCC takes the last level given,
    # and the user flags follow it on every compile line.
    if args.opt:
        build_args += ["-CFLAGS", args.opt]

    build = BUILDS[args.build]
    level = args.opt or "-Os"
    print(f"gls: {args.testcase} with {args.top} from {args.netlist}, {args.build} build, C++ at {level}", flush=True)
    started = time.monotonic()
    run_cocotb(
        area=args.area,
        toplevel="hm_tb_top",
        sources=sources,
        test_module="top_tests",
        parameters={"Build": build},
        defines={"FUNCTIONAL": 1},
        testcase=args.testcase,
        seed=args.seed,
        build_args=build_args,
        extra_env={"HM_BUILD": str(build)},
        binds=False,
    )
    print(f"gls: PASS, {args.testcase} with the {args.top} netlist after {time.monotonic() - started:.0f} s", flush=True)


if __name__ == "__main__":
    main()
