"""Import paths and build limits for the pilot tracker tests."""

import sys
from pathlib import Path

import cocotb_tools.runner

HERE = Path(__file__).resolve().parent
DV = HERE.parents[2]
for path in (DV / "tb", DV / "model", HERE.parent / "chest", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Compile the generated C++ with two jobs at most
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
