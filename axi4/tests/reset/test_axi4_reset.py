"""pytest entry of the checker-reset bench: axi4_checker's own reset in the middle of traffic,
through the top-level harness and its environment, one build per parameter set."""

import os
import sys
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"
RTL = HERE.parent.parent / "rtl"
MODELS = HERE.parent.parent.parent / "common" / "tests" / "models" / "models.f"
# The simulator's Python path is this process's: the top bench's environment must be on it.
for _path in (str(HERE), str(TOP)):
    if _path not in sys.path:
        sys.path.insert(0, _path)
# DATA_W, ID_W, USER_W, MAX_WR, MAX_RD, EARLY_W, HIST_DEPTH: two of the top bench's builds
# (same build folders), the default set and one with small trackers.
BUILDS = {
    "d64i4": (64, 4, 0, 16, 16, 8, 64),
    "d32i4": (32, 4, 2, 4, 4, 4, 16),
}
CASES = ["reset_traffic_then_aresetn", "reset_traffic_then_sync", "reset_perturbed_traffic",
         "channel_rules_first_cycle",
         "ready_wait_from_n0", "valid_reset_first_cycle", "synchronised_at_once",
         "sync_write_in_flight", "sync_b_matched_to_later_write", "sync_read_in_flight",
         "sync_beats_waiting", "sync_boundary", "sync_keeps_lost_mode", "unsync_registers",
         "unplaced_saturation"]
# The small build runs every case but the 21,846-cycle saturation run.
CASES_BY_BUILD = {"d64i4": CASES, "d32i4": [c for c in CASES if c != "unplaced_saturation"]}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 17
_outcomes = {}


def outcome(build: str) -> dict:
    if build not in _outcomes:
        values = BUILDS[build]
        data_w, id_w, user_w, max_wr, max_rd, early_w, depth = values
        sources = (cmn_runner.read_file_list(RTL / "axi4_checker.f")
                   + cmn_runner.read_file_list(MODELS) + [TOP / "axi4_top_tb.sv"])
        build_dir = cmn_runner.build(f"axi4_c/top_{build}", "axi4_top_tb", sources,
                                     parameters={"DATA_W": data_w, "ID_W": id_w,
                                                 "USER_W": user_w, "MAX_WR": max_wr,
                                                 "MAX_RD": max_rd, "EARLY_W": early_w,
                                                 "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(TOP), str(HERE.parent)]),
               "AXI4_PARAMS": ",".join(str(v) for v in values)}
        _outcomes[build] = cmn_runner.run(build_dir, "axi4_top_tb", "cocotb_axi4_reset", HERE,
                                          SEED, "cocotb_axi4_reset",
                                          testcase=CASES_BY_BUILD[build], extra_env=env)
    return _outcomes[build]


def _params():
    for build, cases in CASES_BY_BUILD.items():
        for case in cases:
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_reset(build, case):
    cmn_runner.check_outcome(outcome(build), case)
