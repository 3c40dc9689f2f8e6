"""pytest entry of the broken-chain bench: one build holding every chain variant."""

from pathlib import Path

import pytest

from snap_env.entry import Entry

HERE = Path(__file__).resolve().parent
BUILDS = {"broken": ({}, [HERE / "snap_tb_chain.sv"], {})}
CASES = {"broken": [f"variant_{v}" for v in range(6)]}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 17
ENTRY = Entry(HERE, "snap_broken_tb", "cocotb_snap_broken", BUILDS, SEED)


@pytest.mark.parametrize("build,case", ENTRY.params(CASES, KNOWN_FAILURES))
def test_broken_chain(build, case, capsys):
    ENTRY.check(build, case, capsys, CASES[build], needs_figures=True)
