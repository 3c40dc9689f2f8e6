"""pytest entry of the snap_ctrl unit bench: one build, the chain played by the bench."""

from pathlib import Path

import pytest

from snap_env.entry import Entry

HERE = Path(__file__).resolve().parent
BUILDS = {"s4w4": ({}, [], {})}
CASES = {"s4w4": ["capture_strobe_and_dump", "integrity_check", "header_corruption",
                  "select_and_lanes",
                  "chain_test_tokens",
                  "chain_test_not_returned", "select_not_returned", "abandoned_dump",
                  "memory_ring_and_stop", "counter_saturation", "random_traffic",
                  "reset_in_operation"]}
FIGURES = {"capture_strobe_and_dump", "integrity_check", "header_corruption", "abandoned_dump", "counter_saturation",
           "random_traffic"}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 29
ENTRY = Entry(HERE, "snap_ctrl_tb", "cocotb_snap_ctrl", BUILDS, SEED)


@pytest.mark.parametrize("build,case", ENTRY.params(CASES, KNOWN_FAILURES))
def test_ctrl(build, case, capsys):
    ENTRY.check(build, case, capsys, CASES[build], needs_figures=case in FIGURES)
