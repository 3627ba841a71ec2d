#!/usr/bin/env python3
"""List the RAMs of the elaborated design and the SRAM macros they map to."""

import argparse
import collections
import json
import os
import pathlib
import re
import subprocess
import sys

SRAM_DIR = pathlib.Path(os.environ.get("PDK_ROOT", "/opt/pdk")) / "ihp-sg13g2/libs.ref/sg13g2_sram"
WRAPPERS = ("hm_ram_sp", "hm_ram_1r1w")


def elaborate(filelist, defines, json_path):
    """Elaborate the design with its hierarchy kept and write it as JSON."""
    define_args = " ".join(f"-D {name}" for name in defines.split())
    libs = " ".join(str(path) for path in sorted(SRAM_DIR.glob("lib/*_typ_1p20V_25C.lib")))
    script = (
        f"read_liberty -lib {libs}; "
        f"read_slang -D SYNTHESIS {define_args} --keep-hierarchy --compat=vcs "
        f"--ignore-assertions -F {filelist} --top hm_top; "
        f"hierarchy -top hm_top; write_json {json_path}"
    )
    print(f"ramlist: elaborating {filelist}", flush=True)
    result = subprocess.run(["yosys", "-q", "-p", script], capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"ramlist: yosys failed\n{result.stdout}{result.stderr}")
    with open(json_path) as handle:
        return json.load(handle)["modules"]


def macro_areas():
    """Read the footprint of every macro from its LEF."""
    areas = {}
    for lef in SRAM_DIR.glob("lef/*.lef"):
        size = re.search(r"SIZE\s+([\d.]+)\s+BY\s+([\d.]+)", lef.read_text())
        areas[lef.stem] = float(size.group(1)) * float(size.group(2))
    return areas


def leaf_cells(modules, name):
    """Count the macro cells below one module."""
    counts = collections.Counter()
    for cell in modules[name]["cells"].values():
        kind = cell["type"]
        if kind.startswith("RM_IHPSG13_"):
            counts[kind] += 1
        elif kind in modules:
            counts.update(leaf_cells(modules, kind))
    return counts


def shape(module):
    """Return depth and width of the array inside a flop-based wrapper."""
    for memory in module.get("memories", {}).values():
        return memory["size"], memory["width"]
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--filelist", required=True, help="synthesis file list")
    parser.add_argument("--rtl-filelist", required=True, help="RTL file list")
    parser.add_argument("--defines", default="", help="macros to define")
    parser.add_argument("--work", required=True, help="folder for the JSON files")
    args = parser.parse_args()

    work = pathlib.Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    rtl = elaborate(args.rtl_filelist, args.defines, work / "ramlist_rtl.json")
    syn = elaborate(args.filelist, args.defines, work / "ramlist_syn.json")
    areas = macro_areas()

    # Pair every RTL wrapper with its synthesis view by instance path
    rows = []
    for name, module in sorted(rtl.items()):
        kind, _, path = name.partition("$")
        if kind not in WRAPPERS:
            continue
        depth, width = shape(module)
        macros = leaf_cells(syn, name) if name in syn else collections.Counter()
        rows.append((path, kind, depth, width, macros))

    totals = collections.Counter()
    print(f"{'instance':70} {'kind':11} {'depth':>6} {'width':>5} {'kbit':>7}  mapping")
    for path, kind, depth, width, macros in rows:
        mapping = ", ".join(f"{count} x {cell}" for cell, count in sorted(macros.items())) or "flops"
        print(f"{path:70} {kind:11} {depth:6} {width:5} {depth * width / 1024:7.1f}  {mapping}")
        totals.update(macros)

    print()
    print(f"{'macro':40} {'count':>5} {'area mm2':>9}")
    total_area = 0.0
    for cell, count in sorted(totals.items()):
        area = count * areas[cell] / 1e6
        total_area += area
        print(f"{cell:40} {count:5} {area:9.3f}")
    print(f"{'total':40} {sum(totals.values()):5} {total_area:9.3f}")
    flop_bits = sum(depth * width for _, _, depth, width, macros in rows if not macros)
    print(f"ramlist: {len(rows)} RAMs, {sum(totals.values())} macros, "
          f"{total_area:.3f} mm2 of macros, {flop_bits} bits in flops")


if __name__ == "__main__":
    main()
