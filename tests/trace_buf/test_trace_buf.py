"""pytest entry of the sp_trace_buf bench: small depths (behavioural array) and 1024 (macros)."""

import pytest

from sp_runner import BUILD, MODELS, RTL, run_bench

from pathlib import Path

SOURCES = [RTL / "survey_probe_pkg.sv", RTL / "sp_trace_ram.sv", RTL / "sp_trace_buf.sv",
           Path(__file__).resolve().parent / "tb_trace_buf.sv"]
MACRO_SOURCES = SOURCES + [MODELS / "fakeram_256x128.sv"]

# build name: (TRACE_DEPTH, AUTO_ARM, sources)
BUILDS = {
    "trace_buf_d16": (16, 1, SOURCES),
    "trace_buf_d32_noauto": (32, 0, SOURCES),
    "trace_buf_d1024": (1024, 1, MACRO_SOURCES),
}

SMALL_CASES = ["pre_count_classes", "pre_depth_across_wrap", "early_trigger", "auto_arm_reset",
               "capture_modes", "disarm_cases", "fires_in_post", "arm_after_read", "no_loss",
               "reset_in_operation", "random_long_a", "random_long_b", "watchdog_fires"]
NOAUTO_CASES = ["auto_arm_reset", "reset_in_operation", "arm_after_read", "random_long_a"]
MACRO_CASES = ["pre_count_classes", "pre_depth_across_wrap", "early_trigger", "arm_after_read",
               "no_loss", "auto_arm_reset", "random_long_a"]


def _seed(base, case, cases):
    return base + cases.index(case)


def _run(monkeypatch, build, testcase, seed):
    depth, auto_arm, sources = BUILDS[build]
    monkeypatch.setenv("SP_TB_DEPTH", str(depth))
    monkeypatch.setenv("SP_TB_AUTO_ARM", str(auto_arm))
    if testcase is None:
        monkeypatch.setenv("SP_TB_COVERAGE_FILE", str(BUILD / build / "coverage.yml"))
    run_bench("trace_buf", "tb_trace_buf", "cocotb_trace_buf",
              parameters={"TRACE_DEPTH": depth, "AUTO_ARM": auto_arm}, seed=seed,
              sources=sources, testcase=testcase, build_name=build)


@pytest.mark.parametrize("case", SMALL_CASES)
def test_d16(monkeypatch, case):
    _run(monkeypatch, "trace_buf_d16", case, _seed(1000, case, SMALL_CASES))


@pytest.mark.parametrize("case", NOAUTO_CASES)
def test_d32_noauto(monkeypatch, case):
    _run(monkeypatch, "trace_buf_d32_noauto", case, _seed(2000, case, NOAUTO_CASES))


@pytest.mark.parametrize("case", MACRO_CASES)
def test_d1024_macros(monkeypatch, case):
    _run(monkeypatch, "trace_buf_d1024", case, _seed(3000, case, MACRO_CASES))


@pytest.mark.parametrize("build", ["trace_buf_d16", "trace_buf_d32_noauto"])
def test_coverage_closure(monkeypatch, build):
    """The whole list in one run, then every capture cover point must have been hit."""
    _run(monkeypatch, build, None, 4000)
