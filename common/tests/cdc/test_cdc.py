"""pytest entry of the common crossing pieces' unit bench: one build, one simulation."""

import json
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
CASES = ["random_ratios", "drifting_clocks", "coincident_edges", "reset_source_in_operation",
         "reset_destination_in_operation", "reset_both_in_operation",
         "clear_source_in_reset_of_destination", "clear_destination_in_reset_of_source"]
# Cases that fail against the specification: case -> reason.
KNOWN_FAILURES = {}
SEED = 3
_outcome = {}


def outcome() -> dict:
    if not _outcome:
        sources = [RTL / "cmn_sync.sv", RTL / "cmn_hs_cross.sv", HERE / "cdc_tb.sv"]
        build_dir = cmn_runner.build("cdc/unit", "cdc_tb", sources, parameters={"DATA_W": 8})
        figures = build_dir / "figures.json"
        figures.unlink(missing_ok=True)
        env = {"PYTHONPATH": str(HERE), "CDC_FIGURES": str(figures)}
        _outcome.update(cmn_runner.run(build_dir, "cdc_tb", "cocotb_cdc", HERE, SEED,
                                       "cocotb_cdc", extra_env=env))
        _outcome["figures"] = json.loads(figures.read_text()) if figures.exists() else None
    return _outcome


def _params():
    for case in CASES:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[case]))
        yield pytest.param(case, id=case, marks=marks)


@pytest.mark.parametrize("case", list(_params()))
def test_cdc(case, capsys):
    result = outcome()
    cmn_runner.check_outcome(result, case)
    if case == "random_ratios":
        fig = result["figures"]
        assert fig is not None, "the bench wrote no figures"
        parts = [f"{name}: {v['transfers']} transfers, valid at dst edge "
                 f"{v['valid_edge_min']}..{v['valid_edge_max']} after launch"
                 for name, v in fig["random_ratios"].items()]
        with capsys.disabled():
            print("\n[make test] cdc unit bench, random_ratios: " + "; ".join(parts))
