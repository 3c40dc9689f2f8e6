"""Make the common build-and-run helper, the clock-domain bench pieces and the cross-trigger
matrix reference model importable."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parent.parent / "common" / "tests" / "cdc"))
sys.path.insert(0, str(HERE.parent.parent / "common" / "tests"))
