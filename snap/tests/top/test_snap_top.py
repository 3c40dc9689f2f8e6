"""pytest entry of the top-level bench on snap_chain: one build per parameter set."""

import json
from pathlib import Path

import pytest

from snap_env.entry import Entry

HERE = Path(__file__).resolve().parent
MIXED1 = [1, 33, 64, 7, 100]
MIXED2 = [512, 5, 32, 31, 96, 1]


def build(segments, chain_w, seg_w, snap_words, table):
    if table == 1:
        widths, ids = MIXED1, [0x11 * (i + 1) for i in range(5)]
    elif table == 2:
        widths, ids = MIXED2, [0xA0 + i for i in range(6)]
    else:
        widths, ids = [seg_w] * segments, list(range(segments))
    spec = {"SEGMENTS": segments, "CHAIN_W": chain_w, "SEG_W_TAB": widths,
            "SEG_ID_TAB": ids, "SNAP_WORDS": snap_words}
    parameters = {"SEGMENTS": segments, "CHAIN_W": chain_w, "SEG_W": seg_w,
                  "SNAP_WORDS": snap_words, "TABLE": table}
    return parameters, [], {"SNAP_PARAMS": json.dumps(spec)}


BUILDS = {
    "d16x64": build(16, 8, 64, 1024, 0),
    "mix5w1": build(5, 1, 1, 128, 1),
    "mix6w32": build(6, 32, 1, 256, 2),
}
FULL = ["identification", "capture_trig_in", "capture_sw_trigger", "select_masks",
        "chain_w_lanes", "trigger_during_dump", "triggers_during_passes", "stop_when_full",
        "ring_mode",
        "periodic_timer", "periodic_priority", "sources_and_enables", "reads_during_dump",
        "commit_pending", "landing_missed_trigger",
        "pending_missed_trigger", "fault_pin_at_landing",
        "chain_test", "rearm_clear_time", "reset_in_operation", "random_traffic"]
SHORT = ["identification", "capture_trig_in", "select_masks", "chain_w_lanes",
         "trigger_during_dump", "triggers_during_passes", "stop_when_full", "ring_mode",
         "chain_test",
         "reset_in_operation", "random_traffic"]
CASES = {"d16x64": FULL, "mix5w1": SHORT, "mix6w32": SHORT}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 5
POWER_UP_SEED = 13
ENTRY = Entry(HERE, "snap_top_tb", "cocotb_snap_top", BUILDS, SEED)


# Cases that print measured figures and fail without them.
FIGURES = {"capture_trig_in", "capture_sw_trigger", "select_masks", "chain_w_lanes",
           "trigger_during_dump", "stop_when_full", "ring_mode", "periodic_timer",
           "periodic_priority", "triggers_during_passes",
           "landing_missed_trigger", "pending_missed_trigger",
           "fault_pin_at_landing", "chain_test", "random_traffic"}


@pytest.mark.parametrize("build,case", ENTRY.params(CASES, KNOWN_FAILURES))
def test_top(build, case, capsys):
    ENTRY.check(build, case, capsys, CASES[build], needs_figures=case in FIGURES)


def test_power_up_second_seed(capsys):
    ENTRY.check("d16x64", "capture_trig_in", capsys, ["capture_trig_in"], True, POWER_UP_SEED)
