"""Import paths for the top-level tests."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
for folder in ("tb", "model"):
    path = str(DV / folder)
    if path not in sys.path:
        sys.path.insert(0, path)
