"""Test set-up for the reference model: puts dv/model and dv/tests/cases on sys.path."""

import sys
from pathlib import Path

DV = Path(__file__).resolve().parents[2]
for sub in (DV / "model", DV / "tests" / "cases", Path(__file__).resolve().parent):
    if str(sub) not in sys.path:
        sys.path.insert(0, str(sub))
