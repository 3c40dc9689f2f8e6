"""pytest entry of the trace_comp top-level bench: one build per parameter set, one simulation
each; the compression figures printed as make test lines."""

import json
import os
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent.parent
RTL = REPO / "tcomp" / "rtl"
# harness, RING_WORDS, AUTO_ARM, field table
BUILDS = {"r1024": ("tcomp_top_tb", 1024, 1, "default"),
          "r32": ("tcomp_top_tb", 32, 0, "default"),
          "wide16": ("tcomp_wide_tb", 16, 1, "wide")}
CASES = {
    "r1024": ["identification", "worst_case_full_rate", "worst_case_trigger_every_cycle",
              "long_runs", "delta_limits", "trigger_in_run", "post_count_and_disarm",
              "random_10", "random_50", "random_100", "reset_in_operation",
              "capture_from_reset", "bad_reads", "commit_rejections", "interrupts",
              "time_load", "arm_edge_cases", "random_registers", "trigger_index_wrap",
              "sync_index_wrap", "disarm_after_reset"],
    "r32": ["identification", "worst_case_full_rate", "wrap_cuts_token", "room_stop",
            "random_50", "reset_in_operation", "bad_reads", "arm_edge_cases",
            "random_registers", "trigger_index_wrap", "sync_index_wrap"],
    "wide16": ["identification", "worst_case_full_rate", "worst_case_trigger_every_cycle",
               "long_runs", "delta_limits", "trigger_in_run", "wrap_cuts_token", "room_stop",
               "random_50", "random_100", "capture_from_reset", "commit_rejections",
               "trigger_index_wrap", "random_registers", "time_load", "sync_index_wrap",
               "disarm_after_reset"],
}
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 5
_outcomes = {}


def outcome(build: str) -> dict:
    if build not in _outcomes:
        top, ring_words, auto_arm, fields = BUILDS[build]
        models = REPO / "common" / "tests" / "models" / "models.f"
        sources = (cmn_runner.read_file_list(RTL / "trace_comp.f")
                   + cmn_runner.read_file_list(models)
                   + cmn_runner.read_file_list(REPO / "tcomp" / "formal" / "bind.f")
                   + [HERE / f"{top}.sv"])
        build_dir = cmn_runner.build(f"tcomp_v/top_{build}", top, sources,
                                     parameters={"RING_WORDS": ring_words,
                                                 "AUTO_ARM": auto_arm})
        figures = build_dir / "figures.json"
        figures.unlink(missing_ok=True)
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)]),
               "TCOMP_FIGURES": str(figures), "TCOMP_FIELDS": fields}
        _outcomes[build] = cmn_runner.run(build_dir, top, "cocotb_tcomp_top", HERE,
                                          SEED, "cocotb_tcomp_top", testcase=CASES[build],
                                          extra_env=env)
        _outcomes[build]["figures"] = (json.loads(figures.read_text())
                                       if figures.exists() else {})
    return _outcomes[build]


def _params():
    for build, cases in CASES.items():
        for case in cases:
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_top(build, case, capsys):
    result = outcome(build)
    cmn_runner.check_outcome(result, case)
    figure = result["figures"].get(case)
    if figure is not None:
        with capsys.disabled():
            print(f"\n[make test] trace_comp top bench, {build} {case}: {figure['line']}")
        assert figure["pass"], f"{case}: {figure['line']}"


@pytest.mark.parametrize("build", list(BUILDS))
def test_records_checked(build, capsys):
    """The records decoded bit for bit over the build's passing cases, as a figure."""
    result = outcome(build)
    figures = result["figures"]
    passed = [case for case in CASES[build] if result.get(case) == "passed"]
    total = sum(figures.get(case, {}).get("records_checked", 0) for case in passed)
    with capsys.disabled():
        print(f"\n[make test] trace_comp top bench, {build} total: {total} records decoded "
              f"bit for bit over {len(passed)} passing cases of {len(CASES[build])}")
    assert passed, f"{build}: no case passed"
