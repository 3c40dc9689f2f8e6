"""pytest entry of the top-level bench: one build per parameter set, one simulation each."""

import os
from pathlib import Path

import pytest

import cmn_runner
from axi4_model.defs import Params
from axi4_model.scenarios import all_cases

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
MODELS = HERE.parent.parent.parent / "common" / "tests" / "models" / "models.f"
# DATA_W, ID_W, USER_W, MAX_WR, MAX_RD, EARLY_W, HIST_DEPTH
BUILDS = {
    "d64i4": (64, 4, 0, 16, 16, 8, 64),
    "d32i4": (32, 4, 2, 4, 4, 4, 16),
    "d128i4": (128, 4, 0, 8, 8, 4, 64),
    "d64i8": (64, 8, 0, 16, 16, 8, 64),
}
FULL = ["identification", "rules", "capacity_limits", "legal_traffic", "perturbed_traffic",
        "perturbed_traffic_w_handshake", "perturbed_traffic_stable_bid",
        "register_traffic", "register_traffic_no_sw_trigger", "sw_trigger_entry",
        "saturation_limits", "history_freeze_and_readout", "register_errors", "commit_validation",
        "trig_in_and_time_base", "hist_trig_unplaced", "reset_in_operation", "cover_points"]
SHORT = ["identification", "rules", "capacity_limits", "legal_traffic", "perturbed_traffic",
         "perturbed_traffic_w_handshake", "perturbed_traffic_stable_bid",
         "history_freeze_and_readout", "reset_in_operation"]
CASES = {"d64i4": FULL, "d32i4": SHORT, "d128i4": SHORT, "d64i8": SHORT}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 7
# Power-up from a second random initial state: the identification case alone.
POWER_UP_SEED = 11
_outcomes = {}


def params(build: str) -> Params:
    data_w, id_w, user_w, max_wr, max_rd, early_w, depth = BUILDS[build]
    return Params(ID_W=id_w, DATA_W=data_w, USER_W=user_w, MAX_WR=max_wr, MAX_RD=max_rd,
                  EARLY_W=early_w, HIST_DEPTH=depth)


def cocotb_tests(build: str) -> list:
    """cocotb tests of a build, in order; "rules" stands for one test per directed case."""
    names = []
    for case in CASES[build]:
        if case == "rules":
            names += ["rule_" + c.name for c in all_cases(params(build), BUILDS[build][6])]
        else:
            names.append(case)
    return names


def outcome(build: str, seed: int = SEED, tests=None) -> dict:
    key = (build, seed)
    if key not in _outcomes:
        data_w, id_w, user_w, max_wr, max_rd, early_w, depth = BUILDS[build]
        sources = (cmn_runner.read_file_list(RTL / "axi4_checker.f")
                   + cmn_runner.read_file_list(MODELS) + [HERE / "axi4_top_tb.sv"])
        build_dir = cmn_runner.build(f"axi4_c/top_{build}", "axi4_top_tb", sources,
                                     parameters={"DATA_W": data_w, "ID_W": id_w,
                                                 "USER_W": user_w, "MAX_WR": max_wr,
                                                 "MAX_RD": max_rd, "EARLY_W": early_w,
                                                 "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)]),
               "AXI4_COVER_DB": str(build_dir / "cover.yml"),
               "AXI4_PARAMS": ",".join(str(v) for v in BUILDS[build])}
        _outcomes[key] = cmn_runner.run(build_dir, "axi4_top_tb", "cocotb_axi4_top", HERE,
                                        seed, "cocotb_axi4_top",
                                        testcase=tests or cocotb_tests(build), extra_env=env)
    return _outcomes[key]


def _params():
    for build in CASES:
        for case in cocotb_tests(build):
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_top(build, case):
    cmn_runner.check_outcome(outcome(build), case)


def test_power_up_second_seed():
    cmn_runner.check_outcome(outcome("d64i4", POWER_UP_SEED, ["identification"]),
                             "identification")
