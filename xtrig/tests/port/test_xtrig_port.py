"""pytest entry of the port front-end unit bench: one build, one simulation."""

import json
import os
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
COMMON = HERE.parent.parent.parent / "common"
UNITS = ["cmn_pkg.sv", "cmn_sync.sv", "cmn_hs_cross.sv"]
XTRIG = ["xtrig_pkg.sv", "xtrig_port_rst.sv", "xtrig_evt_merge.sv", "xtrig_port_in.sv",
         "xtrig_out.sv"]
CASES = ["random_ratios", "merge_saturation", "resets_in_operation", "reset_held_pin",
         "reset_pulse_sweep"]
# Cases that fail against the specification: case -> reason.
KNOWN_FAILURES = {}
SEED = 5
_outcome = {}


def outcome() -> dict:
    if not _outcome:
        sources = ([COMMON / "rtl" / name for name in UNITS] + [RTL / name for name in XTRIG]
                   + [HERE / "xtrig_port_tb.sv"])
        build_dir = cmn_runner.build("xtrig/port", "xtrig_port_tb", sources)
        figures = build_dir / "figures.json"
        figures.unlink(missing_ok=True)
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent),
                                              str(COMMON / "tests" / "cdc")]),
               "XTRIG_PORT_FIGURES": str(figures)}
        _outcome.update(cmn_runner.run(build_dir, "xtrig_port_tb", "cocotb_xtrig_port", HERE,
                                       SEED, "cocotb_xtrig_port", extra_env=env))
        _outcome["figures"] = json.loads(figures.read_text()) if figures.exists() else None
    return _outcome


def _params():
    for case in CASES:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[case]))
        yield pytest.param(case, id=case, marks=marks)


@pytest.mark.parametrize("case", list(_params()))
def test_port(case, capsys):
    result = outcome()
    cmn_runner.check_outcome(result, case)
    if case == "random_ratios":
        fig = result["figures"]
        assert fig is not None, "the bench wrote no figures"
        parts = [f"port clock {name}: {v['events']} events, {v.get('delivered', 0)} delivered, "
                 f"{v.get('merged', 0)} merged" for name, v in fig["random_ratios"].items()]
        with capsys.disabled():
            print("\n[make test] xtrig port bench, random_ratios: " + "; ".join(parts))
    if case in ("reset_held_pin", "reset_pulse_sweep"):
        fig = (result["figures"] or {}).get(case)
        assert fig, f"{case} wrote no figures"
        parts = [f"port clock {period} ps: " + ", ".join(f"{k} {v}" for k, v in sorted(row.items()))
                 for period, row in fig.items()]
        with capsys.disabled():
            print(f"\n[make test] xtrig port bench, {case}: " + "; ".join(parts))
