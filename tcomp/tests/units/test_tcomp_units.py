"""pytest entry of the trace_comp unit benches (packer; compare and encode): one build, one
simulation; the packer's bound properties are bound into the build as concurrent SVA."""

import os
from pathlib import Path

import pytest

import cmn_runner

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent.parent
RTL = REPO / "tcomp" / "rtl"
FORMAL = REPO / "tcomp" / "formal"
CASES = ["pack_idle_cycles", "pack_length_classes", "pack_word_boundaries", "pack_back_to_back_max",
         "pack_from_encoder", "pack_clear_and_reset", "encode_token_kinds",
         "encode_delta_limits", "encode_run_saturation", "encode_trigger_in_run",
         "encode_sync_placement", "encode_uncoded_cycles", "encode_random"]
# Cases that fail against the specification: case -> reason.
KNOWN_FAILURES = {}
# Cases run in a simulation of their own, so that an assertion that stops the simulation
# fails only them.
ALONE = {"pack_idle_cycles"}
SEED = 3
_outcome = {}


def outcome(case: str) -> dict:
    key = case if case in ALONE else ""
    if key not in _outcome:
        sources = (cmn_runner.read_file_list(RTL / "trace_comp.f")
                   + cmn_runner.read_file_list(FORMAL / "bind.f")
                   + [HERE / "tcomp_units_tb.sv"])
        build_dir = cmn_runner.build("tcomp_v/units", "tcomp_units_tb", sources)
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent)])}
        cases = [case] if key else [c for c in CASES if c not in ALONE]
        _outcome[key] = cmn_runner.run(build_dir, "tcomp_units_tb", "cocotb_tcomp_units",
                                       HERE, SEED, f"cocotb_tcomp_units{key}",
                                       testcase=cases, extra_env=env)
    return _outcome[key]


def _params():
    for case in CASES:
        marks = []
        if case in KNOWN_FAILURES:
            marks.append(pytest.mark.xfail(strict=True, reason=KNOWN_FAILURES[case]))
        yield pytest.param(case, id=case, marks=marks)


@pytest.mark.parametrize("case", list(_params()))
def test_units(case):
    cmn_runner.check_outcome(outcome(case), case)
