"""Put the build helper, the three instruments' reference models and their bench agents on
the path of the system bench."""

import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
for path in (REPO / "common" / "tests", REPO / "tests", REPO / "tests" / "top",
             REPO / "ddr3" / "tests", REPO / "ddr3" / "tests" / "top", REPO / "axi4" / "tests",
             REPO / "axi4" / "tests" / "top", HERE):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))
