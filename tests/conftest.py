"""Make the shared helper and the reference model importable from every bench folder."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
