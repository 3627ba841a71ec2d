"""Import paths and build limits for the equalizer tests."""

import sys
from pathlib import Path

import cocotb_tools.runner

DV = Path(__file__).resolve().parents[3]
for folder in ("tb", "model"):
    path = str(DV / folder)
    if path not in sys.path:
        sys.path.insert(0, path)

# Compile the generated C++ with two jobs, so that parallel test workers
# do not overload the machine
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = 2
