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
        "trig_in_and_time_base", "commit_freeze_count_boundary", "hist_trig_unplaced",
        "reset_in_operation", "cover_points"]
SHORT = ["identification", "rules", "capacity_limits", "legal_traffic", "perturbed_traffic",
         "perturbed_traffic_w_handshake", "perturbed_traffic_stable_bid",
         "history_freeze_and_readout", "commit_freeze_count_boundary", "reset_in_operation"]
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


# Further parameter sets, DATA_W, ID_W, USER_W, MAX_WR, MAX_RD, EARLY_W, HIST_DEPTH: user
# signals at DATA_W 64 with both trackers at 32, the most early beats and the history on four
# fakeram7_64x256 banks; DATA_W 256 with ID_W 1 and every tracker at 1; DATA_W 1024 with ID_W 8.
PARAM_BUILDS = {
    "d64u8": (64, 4, 8, 32, 32, 16, 256),
    "d256i1": (256, 1, 0, 1, 1, 1, 64),
    "d1024i8": (1024, 8, 32, 16, 16, 8, 64),
}
PARAM_CASES = ["identification", "rules", "history_freeze_and_readout",
               "commit_freeze_count_boundary", "reset_in_operation", "param_legal_run",
               "param_perturbed_run", "param_capacity_run"]
# The directed cases and the history case name IDs up to 9, which the model takes unmasked:
# they run at ID_W 4 and up.
WIDE_ID_CASES = {"rules", "history_freeze_and_readout"}
# Directed cases with 4-byte writes at addresses such as 0x140 whose beats strobe lanes 0 to
# 3: legal up to DATA_W 512, a WSTRB fault by the specification at DATA_W 1024 (the address's
# lanes are 64 to 67), so their hand-worked outcome holds up to DATA_W 512 only.
NARROW_BUS_CASES = {"rule_AW_UNSTABLE", "rule_B_same_id_order_legal", "rule_B_same_id_order",
                    "rule_B_UNSTABLE_keeps_match", "rule_CAP_WR_at_limit", "rule_CAP_WR_over",
                    "rule_CAP_EARLY_at_limit", "rule_CAP_WR_then_B_NO_ADDR"}
# A start without reset from time 0, one simulation of its own per build named here.
NO_RESET_BUILDS = ["d64i4", "d64u8"]
_param_outcomes = {}


def _all_builds() -> dict:
    return {**BUILDS, **PARAM_BUILDS}


def param_tests(build: str) -> list:
    """cocotb tests of a further build, in order; "rules" stands for every directed case."""
    values = _all_builds()[build]
    data_w, id_w, user_w, max_wr, max_rd, early_w, depth = values
    p = Params(ID_W=id_w, DATA_W=data_w, USER_W=user_w, MAX_WR=max_wr, MAX_RD=max_rd,
               EARLY_W=early_w, HIST_DEPTH=depth)
    names = []
    for case in PARAM_CASES:
        if case in WIDE_ID_CASES and id_w < 4:
            continue
        if case == "rules":
            names += ["rule_" + c.name for c in all_cases(p, depth)
                      if data_w <= 512 or "rule_" + c.name not in NARROW_BUS_CASES]
        else:
            names.append(case)
    return names


def param_outcome(build: str, tests: list, run_name: str) -> dict:
    key = (build, run_name)
    if key not in _param_outcomes:
        values = _all_builds()[build]
        data_w, id_w, user_w, max_wr, max_rd, early_w, depth = values
        sources = (cmn_runner.read_file_list(RTL / "axi4_checker.f")
                   + cmn_runner.read_file_list(MODELS) + [HERE / "axi4_top_tb.sv"])
        build_dir = cmn_runner.build(f"axi4_c/top_{build}", "axi4_top_tb", sources,
                                     parameters={"DATA_W": data_w, "ID_W": id_w,
                                                 "USER_W": user_w, "MAX_WR": max_wr,
                                                 "MAX_RD": max_rd, "EARLY_W": early_w,
                                                 "HIST_DEPTH": depth})
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)]),
               "AXI4_PARAMS": ",".join(str(v) for v in values)}
        modules = "cocotb_axi4_top,cocotb_axi4_params"
        _param_outcomes[key] = cmn_runner.run(build_dir, "axi4_top_tb", modules, HERE, SEED,
                                              run_name, testcase=tests, extra_env=env)
    return _param_outcomes[key]


def _params_new():
    for build in PARAM_BUILDS:
        for case in param_tests(build):
            yield build, case, "cocotb_axi4_params"
    for build in NO_RESET_BUILDS:
        yield build, "no_reset_start", "cocotb_axi4_no_reset"


def _marked_params_new():
    for build, case, run_name in _params_new():
        marks = []
        if (build, case) in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[(build, case)]))
        yield pytest.param(build, case, run_name, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case,run_name", list(_marked_params_new()))
def test_top_params(build, case, run_name):
    tests = param_tests(build) if run_name == "cocotb_axi4_params" else [case]
    cmn_runner.check_outcome(param_outcome(build, tests, run_name), case)
