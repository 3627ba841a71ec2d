#!/usr/bin/env python3
"""Prove a row of the mutant table equivalent with eqy."""

import os
import shutil
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent))

from run_mutants import ROOT, read_table  # noqa: E402

BUILD = Path(os.environ.get("HM_BUILD_ROOT", ROOT / "build"))


def main():
    mutant = sys.argv[1] if len(sys.argv) > 1 else "M10"
    rows = [row for row in read_table() if row["id"] == mutant]
    if not rows:
        raise SystemExit(f"prove: no row {mutant} in the mutant table")
    row = rows[0]
    config = HERE / f"{mutant.lower()}.eqy"
    work = BUILD / "mutants" / "eqy" / mutant
    print(f"prove: {mutant} {row['file']}:{row['line']} with {config.name}", flush=True)

    # Place the mutated file beside a link to the product RTL
    shutil.rmtree(work, ignore_errors=True)
    (work / "gate").mkdir(parents=True)
    (work / "rtl").symlink_to(ROOT / "rtl")
    source = (ROOT / row["file"]).read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(source) or source[index].strip() != row["old"]:
        raise SystemExit(f"prove: line {row['line']} of {row['file']} no longer holds the old text")
    source[index] = source[index].replace(row["old"], row["new"], 1)
    (work / "gate" / Path(row["file"]).name).write_text("".join(source))

    # Run eqy in the work folder
    env = dict(os.environ, TMPDIR="/tmp")
    result = subprocess.run(["eqy", "-f", "-j", "2", "-d", "proof", str(config)], cwd=work, env=env)
    verdict = "PASS" if result.returncode == 0 else "FAIL"
    print(f"prove: {mutant} {verdict}, log in {work / 'proof' / 'logfile.txt'}", flush=True)
    return result.returncode


if __name__ == "__main__":
    sys.exit(main())
