"""pytest entry of the rules unit bench: one build per parameter set, one simulation each."""

import os
from pathlib import Path

import pytest

import cmn_runner
from ddr3_model.scenarios import RULE_MAKERS

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
BUILDS = {"p1r1": (1, 1, 16), "p2r2": (2, 2, 14), "p4r1": (4, 1, 16)}
CASES = ([m.__name__.replace("make_", "rule_") for m in RULE_MAKERS]
         + ["state_and_mode_cases", "burst_term_cases", "trtw_chop_cases_all_slots",
            "refresh_arm_cases", "legal_traffic", "legal_traffic_chopped_reads",
            "commit_under_traffic", "random_commands", "reset_in_operation",
            "perturbed_traffic"])
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 3
_outcomes = {}


def outcome(build: str) -> dict:
    if build not in _outcomes:
        phases, ranks, row_w = BUILDS[build]
        sources = (cmn_runner.read_file_list(RTL / "ddr3_timing_checker.f")
                   + [HERE / "ddr3_rules_tb.sv"])
        build_dir = cmn_runner.build(f"ddr3_c/rules_{build}", "ddr3_rules_tb", sources,
                                     parameters={"PHASES": phases, "RANKS": ranks,
                                                 "ROW_W": row_w})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)])}
        _outcomes[build] = cmn_runner.run(build_dir, "ddr3_rules_tb", "cocotb_ddr3_rules", HERE,
                                          SEED, "cocotb_ddr3_rules", extra_env=env)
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
def test_rules(build, case):
    cmn_runner.check_outcome(outcome(build), case)
