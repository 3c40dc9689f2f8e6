"""pytest entry of the refresh-debt and COMMIT-validation bench: ddr3_timing_checker through the
top-level harness, one build per parameter set, one simulation each."""

import os
import sys
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
TOP = HERE.parent / "top"
RTL = HERE.parent.parent / "rtl"
MODELS = HERE.parent.parent.parent / "common" / "tests" / "models" / "models.f"
# The simulation's Python path is this process's: the top bench's harness must be on it.
if str(TOP) not in sys.path:
    sys.path.insert(0, str(TOP))
# PHASES, RANKS, ROW_W, HIST_DEPTH: the top bench's builds of these sets, shared with it.
BUILDS = {"p2r1": (2, 1, 16, 64), "p4r1": (4, 1, 16, 64), "p1r2": (1, 2, 15, 16)}
CASES = ["refresh_postponed_caught_up", "refresh_ninth_postponed", "refresh_debt_short_gaps",
         "refresh_pulled_in_then_postponed", "refresh_debt_across_self_refresh",
         "refresh_commit_refi", "refresh_ref_not_executed", "refresh_same_cycle_refs",
         "refresh_default_refi", "refresh_two_ranks", "refresh_random_schedules",
         "commit_limit_floors", "commit_relations", "commit_cl_cwl_pairs",
         "commit_right_after_write"]
# Families that need several ranks or several slots per DFI cycle: (PHASES, RANKS) -> runs.
NEEDS = {"refresh_two_ranks": lambda phases, ranks: ranks > 1,
         "refresh_same_cycle_refs": lambda phases, ranks: phases > 1,
         "refresh_default_refi": lambda phases, ranks: phases > 1}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 13
_outcomes = {}


def outcome(build: str) -> dict:
    if build not in _outcomes:
        phases, ranks, row_w, depth = BUILDS[build]
        sources = (cmn_runner.read_file_list(RTL / "ddr3_timing_checker.f")
                   + cmn_runner.read_file_list(MODELS) + [TOP / "ddr3_top_tb.sv"])
        build_dir = cmn_runner.build(f"ddr3_c/top_{build}", "ddr3_top_tb", sources,
                                     parameters={"PHASES": phases, "RANKS": ranks,
                                                 "ROW_W": row_w, "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(TOP), str(HERE.parent)])}
        _outcomes[build] = cmn_runner.run(build_dir, "ddr3_top_tb", "cocotb_ddr3_refresh", HERE,
                                          SEED, "cocotb_ddr3_refresh", extra_env=env)
    return _outcomes[build]


def _params():
    for build in BUILDS:
        for case in CASES:
            if case in NEEDS and not NEEDS[case](*BUILDS[build][:2]):
                continue
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_refresh(build, case):
    cmn_runner.check_outcome(outcome(build), case)
