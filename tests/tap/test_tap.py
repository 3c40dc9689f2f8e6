"""pytest entry of the sp_tap bench. The case list runs in one simulation; every case is
reported on its own from the results file."""

import pytest

from sp_runner import RTL, run_cases

SOURCES = [RTL / "survey_probe_pkg.sv", RTL / "sp_tap.sv"]
BUILD_NAME = "tap"
SEED = 101
# In the cocotb module's order; random_initial_state first meets the simulator's random state.
CASES = ["random_initial_state", "window_edges", "response_window_bits", "grant_timing",
         "random_traffic", "reset_in_operation", "watchdog_fires"]
# case: reason. A case the design fails against the specification stays listed here.
XFAIL = {}

_results = {}


def _run(session, monkeypatch):
    wanted = [item.callspec.params["case"] for item in session.items
              if getattr(item, "callspec", None) is not None
              and item.callspec.params.get("case") in CASES
              and item.module.__name__ == __name__]
    monkeypatch.setenv("SP_TB_CASES", ",".join(wanted or CASES))
    return run_cases("tap", "sp_tap", "cocotb_tap", seed=SEED, sources=SOURCES,
                     build_name=BUILD_NAME)


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=[pytest.mark.xfail(strict=True, reason=XFAIL[case])]
                 if case in XFAIL else []) for case in CASES])
def test_tap(request, monkeypatch, case):
    if "tap" not in _results:
        _results["tap"] = _run(request.session, monkeypatch)
    result = _results["tap"].get(case, _results["tap"][""])
    assert result == "passed", f"tap {case}: {result}"
