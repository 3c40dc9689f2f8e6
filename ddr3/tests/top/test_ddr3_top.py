"""pytest entry of the top-level bench: one build per parameter set, one simulation each."""

import os
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
# PHASES, RANKS, ROW_W, HIST_DEPTH
BUILDS = {"p2r1": (2, 1, 16, 64), "p1r2": (1, 2, 15, 16), "p4r1": (4, 1, 16, 64)}
CASES = ["identification", "rule_violations", "legal_traffic_and_history",
         "history_freeze_and_errors", "commit_validation_and_under_traffic", "commit_boundary",
         "trig_in_and_time_base", "reset_in_operation", "reset_in_operation_no_alarm",
         "perturbed_traffic", "cover_points"]
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 7
_outcomes = {}


def outcome(build: str) -> dict:
    if build not in _outcomes:
        phases, ranks, row_w, depth = BUILDS[build]
        models = HERE.parent.parent.parent / "common" / "tests" / "models" / "models.f"
        sources = (cmn_runner.read_file_list(RTL / "ddr3_timing_checker.f")
                   + cmn_runner.read_file_list(models) + [HERE / "ddr3_top_tb.sv"])
        build_dir = cmn_runner.build(f"ddr3_c/top_{build}", "ddr3_top_tb", sources,
                                     parameters={"PHASES": phases, "RANKS": ranks,
                                                 "ROW_W": row_w, "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)]),
               "DDR3_COVER_DB": str(build_dir / "cover.yml")}
        _outcomes[build] = cmn_runner.run(build_dir, "ddr3_top_tb", "cocotb_ddr3_top", HERE, SEED,
                                          "cocotb_ddr3_top", extra_env=env)
    return _outcomes[build]


def _params():
    for build in BUILDS:
        for case in CASES:
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_top(build, case):
    cmn_runner.check_outcome(outcome(build), case)
