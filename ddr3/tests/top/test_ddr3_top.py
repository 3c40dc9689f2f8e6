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
         "perturbed_traffic", "commit_fault_enable_boundary", "trtw_chopped_on_the_fly",
         "commit_history_set_boundary", "cover_points"]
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


# Further parameter sets, PHASES, RANKS, ROW_W, HIST_DEPTH: RANKS 3 and 4, ROW_W 13, and the
# history on the macros through the common RAM wrapper (HIST_DEPTH 256 of 160-bit entries on
# four fakeram7_64x256 banks, 128 of 224 bits on two, 256 of 128 bits on one fakeram_256x128).
# Each runs three cases of cocotb_ddr3_top and the cases of cocotb_ddr3_params.
PARAM_BUILDS = {"p2r3": (2, 3, 13, 256), "p4r4": (4, 4, 16, 128), "p1r4": (1, 4, 15, 256)}
PARAM_CASES = ["identification", "history_freeze_and_errors", "reset_in_operation",
               "param_legal_run", "param_perturbed_run", "param_top_rank_rules"]
# A start without reset from time 0, one simulation of its own on a build above.
NO_RESET_BUILDS = ["p2r1", "p2r3"]
_param_outcomes = {}


def param_outcome(build: str, cases: list, run_name: str) -> dict:
    key = (build, run_name)
    if key not in _param_outcomes:
        phases, ranks, row_w, depth = {**BUILDS, **PARAM_BUILDS}[build]
        models = HERE.parent.parent.parent / "common" / "tests" / "models" / "models.f"
        sources = (cmn_runner.read_file_list(RTL / "ddr3_timing_checker.f")
                   + cmn_runner.read_file_list(models) + [HERE / "ddr3_top_tb.sv"])
        build_dir = cmn_runner.build(f"ddr3_c/top_{build}", "ddr3_top_tb", sources,
                                     parameters={"PHASES": phases, "RANKS": ranks,
                                                 "ROW_W": row_w, "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)])}
        _param_outcomes[key] = cmn_runner.run(build_dir, "ddr3_top_tb",
                                              "cocotb_ddr3_top,cocotb_ddr3_params", HERE, SEED,
                                              run_name, testcase=cases, extra_env=env)
    return _param_outcomes[key]


def _param_cases():
    for build in PARAM_BUILDS:
        for case in PARAM_CASES:
            yield build, case, "cocotb_ddr3_params"
    for build in NO_RESET_BUILDS:
        yield build, "no_reset_start", "cocotb_ddr3_no_reset"


def _params_new():
    for build, case, run_name in _param_cases():
        marks = []
        if (build, case) in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True,
                                           reason=KNOWN_FAILURES[(build, case)]))
        yield pytest.param(build, case, run_name, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case,run_name", list(_params_new()))
def test_top_params(build, case, run_name):
    cases = PARAM_CASES if run_name == "cocotb_ddr3_params" else [case]
    cmn_runner.check_outcome(param_outcome(build, cases, run_name), case)
