import sys
from pathlib import Path

DV = Path(__file__).resolve().parent
for sub in ("", "model", "harness"):
    path = str(DV / sub)
    if path not in sys.path:
        sys.path.insert(0, path)
