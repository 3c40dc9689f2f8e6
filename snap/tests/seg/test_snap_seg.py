"""pytest entry of the snap_seg unit bench: one build of three segments."""

from pathlib import Path

import pytest

from snap_env.entry import Entry

HERE = Path(__file__).resolve().parent
BUILDS = {"seg3": ({}, [], {})}
CASES = {"seg3": ["reset_values", "select_bypass_header", "capture_countdown", "random_tokens",
                  "reset_in_operation"]}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 23
ENTRY = Entry(HERE, "snap_seg_tb", "cocotb_snap_seg", BUILDS, SEED)


@pytest.mark.parametrize("build,case", ENTRY.params(CASES, KNOWN_FAILURES))
def test_seg(build, case, capsys):
    ENTRY.check(build, case, capsys, CASES[build])
