"""Import paths for the control unit tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[2]
for folder in (HERE, DV / "tb", DV / "model"):
    path = str(folder)
    if path not in sys.path:
        sys.path.insert(0, path)
