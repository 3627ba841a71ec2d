"""Import paths for the replay store tests."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
DV = HERE.parents[2]
for path in (DV / "tb", DV / "model", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
