"""pytest entry of the sp_trace_buf bench: a small depth (behavioural array, AUTO_ARM = 0),
depth 64 (one fakeram_256x128 with its upper address bits tied to 0, AUTO_ARM = 1) and the
defaults (1024, four fakeram_256x128 banks, AUTO_ARM = 1). Each build runs its case list in one
simulation; every case is reported on its own from the results file."""

from pathlib import Path

import pytest

from sp_runner import BUILD, MODELS, RTL, read_file_list, run_cases

SOURCES = [RTL / "survey_probe_pkg.sv", RTL / "sp_trace_ram.sv", RTL / "sp_trace_buf.sv",
           Path(__file__).resolve().parent / "tb_trace_buf.sv"]
MACRO_SOURCES = SOURCES + read_file_list(MODELS / "models.f")

# In the cocotb module's order; random_initial_state first meets the simulator's random state.
ALL_CASES = ["random_initial_state", "pre_count_0", "pre_count_1", "pre_count_half",
             "pre_count_depth", "pre_count_other", "pre_depth_across_wrap", "full_ring_trigger",
             "early_trigger", "first_cycle_trigger", "auto_stop", "capture_mode_all",
             "capture_mode_active", "capture_mode_window", "disarm_in_pre", "disarm_in_post",
             "fires_in_post", "arm_after_read", "read_data_holds", "timestamp", "no_loss",
             "auto_arm_reset", "reset_in_operation", "random_long_a", "random_long_b",
             "watchdog_fires", "coverage_closure"]
# At the default depth, the cases that drive the macro path differently from the small build:
# the capture modes other than ALL and the second random seed only cost time there.
MACRO_CASES = [case for case in ALL_CASES
               if case not in ("capture_mode_active", "capture_mode_window", "random_long_b")]
# build name: TRACE_DEPTH, AUTO_ARM, sources, simulator seed, cases
BUILDS = {
    "trace_buf_d16_noauto": (16, 0, SOURCES, 1000, ALL_CASES),
    "trace_buf_d64": (64, 1, MACRO_SOURCES, 2000, ALL_CASES),
    "trace_buf_d1024": (1024, 1, MACRO_SOURCES, 3000, MACRO_CASES),
}
# (build, case): reason. A case the design fails against the specification stays listed here.
XFAIL = {}

_results = {}


def _selected(session, build):
    names = []
    for item in session.items:
        callspec = getattr(item, "callspec", None)
        if callspec is not None and callspec.params.get("build") == build:
            names.append(callspec.params["case"])
    return names


def _run_build(session, build, monkeypatch):
    depth, auto_arm, sources, seed, cases = BUILDS[build]
    wanted = _selected(session, build)
    # Coverage goals need the whole list in the same run.
    if "coverage_closure" in wanted or not wanted:
        wanted = list(cases)
    monkeypatch.setenv("SP_TB_DEPTH", str(depth))
    monkeypatch.setenv("SP_TB_AUTO_ARM", str(auto_arm))
    monkeypatch.setenv("SP_TB_CASES", ",".join(wanted))
    monkeypatch.setenv("SP_TB_COVERAGE_FILE", str(BUILD / build / "coverage.yml"))
    return run_cases("trace_buf", "tb_trace_buf", "cocotb_trace_buf", seed=seed,
                     build_name=build, sources=sources,
                     parameters={"TRACE_DEPTH": depth, "AUTO_ARM": auto_arm})


def _check(request, monkeypatch, build, case):
    if build not in _results:
        _results[build] = _run_build(request.session, build, monkeypatch)
    result = _results[build].get(case, _results[build][""])
    assert result == "passed", f"{build} {case}: {result}"


def _params(build):
    params = []
    for case in BUILDS[build][4]:
        reason = XFAIL.get((build, case))
        marks = [pytest.mark.xfail(strict=True, reason=reason)] if reason else []
        params.append(pytest.param(build, case, marks=marks, id=case))
    return params


@pytest.mark.parametrize("build,case", _params("trace_buf_d16_noauto"))
def test_d16_noauto(request, monkeypatch, build, case):
    _check(request, monkeypatch, build, case)


@pytest.mark.parametrize("build,case", _params("trace_buf_d64"))
def test_d64_one_macro(request, monkeypatch, build, case):
    _check(request, monkeypatch, build, case)


@pytest.mark.parametrize("build,case", _params("trace_buf_d1024"))
def test_d1024_macros(request, monkeypatch, build, case):
    _check(request, monkeypatch, build, case)
