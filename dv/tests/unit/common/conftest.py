"""Import paths and build limits for the common block tests."""

import sys
from pathlib import Path

import cocotb_tools.runner

DV = Path(__file__).resolve().parents[3]
for folder in ("tb", "model"):
    path = str(DV / folder)
    if path not in sys.path:
        sys.path.insert(0, path)

# Compile the generated C++ with at most two jobs, to keep builds light on
# a shared machine
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
