"""pytest entry of the system bench: one build, one simulation running every case; each case's
figures printed as a [make test] line."""

import json
import os
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
LISTS = ["rtl/survey_probe.f", "tests/models/models.f", "formal/bind.f",
         "ddr3/rtl/ddr3_timing_checker.f", "axi4/rtl/axi4_checker.f",
         "common/tests/models/models.f", "xtrig/rtl/xtrig_matrix.f", "xtrig/formal/bind.f"]
CASES = ["inject_survey_probe", "inject_ddr3", "inject_axi4", "two_close_ddr3_axi4",
         "two_close_axi4_survey_probe", "inject_ddr3_slow_matrix", "inject_axi4_fast_matrix",
         "reset_survey_probe_then_ddr3"]
# Cases that fail against the specification: case -> reason.
KNOWN_FAILURES = {}
SEED = 3
_outcome = {}


def sources():
    files = []
    for name in LISTS:
        for path in cmn_runner.read_file_list(REPO / name):
            if path not in files:
                files.append(path)
    return files + [HERE / "system_tb.sv"]


def outcome():
    if not _outcome:
        build_dir = cmn_runner.build("system", "system_tb", sources())
        figures = build_dir / "figures"
        figures.mkdir(exist_ok=True)
        for stale in figures.glob("*.json"):
            stale.unlink()
        env = {"PYTHONPATH": os.pathsep.join(str(p) for p in (
            HERE, REPO / "common" / "tests", REPO / "tests", REPO / "tests" / "top",
            REPO / "ddr3" / "tests", REPO / "ddr3" / "tests" / "top", REPO / "axi4" / "tests",
            REPO / "axi4" / "tests" / "top")),
            "SYSTEM_FIGURES_DIR": str(figures), "SYSTEM_SEED": str(SEED)}
        _outcome.update(cmn_runner.run(build_dir, "system_tb", "cocotb_system", HERE, SEED,
                                       "cocotb_system", extra_env=env))
        _outcome["__figures__"] = figures
    return _outcome


def _params():
    for case in CASES:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[case]))
        yield pytest.param(case, id=case, marks=marks)


@pytest.mark.parametrize("case", list(_params()))
def test_system(case, capsys):
    result = outcome()
    cmn_runner.check_outcome(result, case)
    path = result["__figures__"] / f"figures_{case}.json"
    assert path.exists(), f"{case} wrote no figures"
    fig = json.loads(path.read_text())
    with capsys.disabled():
        print(f"\n[make test] system bench, {case}: " + fig.get("summary", json.dumps(fig)))
