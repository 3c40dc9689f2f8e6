"""pytest entry of the snap_ctrl unit bench: one build, the chain played by the bench."""

import json
from pathlib import Path

import pytest

from snap_env.entry import Entry

HERE = Path(__file__).resolve().parent
S2W8 = {"SEGMENTS": 2, "CHAIN_W": 8, "SEG_W_TAB": [64, 64], "SNAP_WORDS": 128}
BUILDS = {"s4w4": ({}, [], {}),
          # the design review's set: two segments of 64 bits, CHAIN_W 8, 128 words
          "s2w8": ({"SEGMENTS": 2, "CHAIN_W": 8, "SNAP_WORDS": 128, "SEG_W": 64}, [],
                   {"SNAP_PARAMS": json.dumps(S2W8)})}
CASES = {"s4w4": ["capture_strobe_and_dump", "integrity_check", "header_corruption",
                  "select_and_lanes",
                  "chain_test_tokens",
                  "chain_test_not_returned", "select_not_returned", "abandoned_dump",
                  "memory_ring_and_stop", "counter_saturation", "random_traffic",
                  "reset_in_operation", "abandon_slow_return", "abandon_cycle"],
         "s2w8": ["capture_strobe_and_dump", "abandon_slow_return", "abandon_record_end",
                  "abandon_cycle"]}
FIGURES = {"capture_strobe_and_dump", "integrity_check", "header_corruption", "abandoned_dump",
           "counter_saturation", "random_traffic", "abandon_slow_return", "abandon_cycle",
           "abandon_record_end"}
# Cases that fail against the specification: (build, case) -> reason.
CYCLE = ("the RTL abandons a dump in cycle t + B + 79 (its counter is 1 in cycle t); the text "
         "abandons a payload not all back by t + B + 80: a payload whose last beat is in the "
         "tail flop in t + B + 79 or t + B + 80 is abandoned (BAD, CHAIN_BROKEN) instead of "
         "completing, and a word whose last beat is there in t + B + 79 is not received")
RECORD_END = ("when a record's last word completes in the cycle before the abandon, the "
              "CHAIN_BROKEN record names that record's segment with the position of the next "
              "record's header (D = 89: segment 0, word 3); the text's expected segment is the "
              "next selected one (segment 1): the header walk lags the word count by a cycle")
KNOWN_FAILURES = {("s4w4", "abandon_cycle"): CYCLE, ("s2w8", "abandon_cycle"): CYCLE,
                  ("s2w8", "abandon_record_end"): RECORD_END}
SEED = 29
ENTRY = Entry(HERE, "snap_ctrl_tb", "cocotb_snap_ctrl", BUILDS, SEED)


@pytest.mark.parametrize("build,case", ENTRY.params(CASES, KNOWN_FAILURES))
def test_ctrl(build, case, capsys):
    ENTRY.check(build, case, capsys, CASES[build], needs_figures=case in FIGURES)
