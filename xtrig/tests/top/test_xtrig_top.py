"""pytest entry of the xtrig_matrix top-level bench: one build per parameter set, one
simulation each; the measured latencies and delivered/merged totals are printed."""

import json
import os
from pathlib import Path

import pytest

import cmn_runner
from xtrig_model.defs import Params

HERE = Path(__file__).resolve().parent
RTL = HERE.parent.parent / "rtl"
# PORTS, CHANNELS, EXT_IN, EXT_OUT, PORT_ASYNC, LOG_DEPTH
BUILDS = {
    "default": Params(4, 4, 1, 1, 0x000C, 32),
    "p2c8": Params(2, 8, 0, 2, 0x0001, 8),
    "p16c1": Params(16, 1, 4, 4, 0x5A5A, 16),
}
RANDOM = ["random_ends", "random_between", "random_drift"]
FULL = RANDOM + ["identification_and_registers", "sw_pulses_and_ext_inputs",
                 "commit_under_traffic", "delays_and_oneshot", "log_freeze_and_full",
                 "commit_validation", "port_reset_in_operation", "matrix_reset_in_operation",
                 "port_reset_held_pin", "merge_saturation", "cover_points"]
# The widest build runs a shorter list: eight port clocks make its simulation the slowest.
WIDE = ["random_drift", "identification_and_registers", "commit_under_traffic",
        "delays_and_oneshot", "log_freeze_and_full", "commit_validation",
        "port_reset_in_operation", "matrix_reset_in_operation"]
CASES = {"default": FULL, "p2c8": FULL, "p16c1": WIDE}
# Cases run in a simulation of their own (a stop by an assertion ends only that run).
ALONE = ["port_reset_short_pulse"]
# Cases that fail against the specification: (build, case) -> reason.
KNOWN_FAILURES = {}
SEED = 7
# Power-up from a second random initial state: the identification case alone.
POWER_UP_SEED = 11
_outcomes = {}


def outcome(build: str, seed: int = SEED, tests=None) -> dict:
    tests = tests or CASES[build]
    key = (build, seed, tuple(tests))
    if key not in _outcomes:
        p = BUILDS[build]
        sources = cmn_runner.read_file_list(RTL / "xtrig_matrix.f") + [HERE / "xtrig_top_tb.sv"]
        build_dir = cmn_runner.build(f"xtrig/top_{build}", "xtrig_top_tb", sources,
                                     parameters={"PORTS": p.PORTS, "CHANNELS": p.CHANNELS,
                                                 "EXT_IN": p.EXT_IN, "EXT_OUT": p.EXT_OUT,
                                                 "PORT_ASYNC": p.PORT_ASYNC,
                                                 "LOG_DEPTH": p.LOG_DEPTH})
        figures = build_dir / f"figures_seed{seed}_{len(tests)}.json"
        figures.unlink(missing_ok=True)
        env = {"PYTHONPATH": os.pathsep.join([str(HERE), str(HERE.parent),
                                              str(HERE.parent.parent.parent / "common" /
                                                  "tests" / "cdc")]),
               "XTRIG_PARAMS": p.as_env(), "XTRIG_FIGURES": str(figures)}
        run_name = "cocotb_xtrig_top" if list(tests) == CASES[build] else \
            "cocotb_xtrig_top_" + "_".join(tests)
        result = cmn_runner.run(build_dir, "xtrig_top_tb", "cocotb_xtrig_top", HERE, seed,
                                run_name, testcase=list(tests), extra_env=env)
        result["figures"] = json.loads(figures.read_text()) if figures.exists() else {}
        _outcomes[key] = result
    return _outcomes[key]


def _print_figures(build: str, case: str, fig: dict, capsys):
    parts = []
    if "events" in fig:
        parts.append(f"{fig['events']} events: {fig['delivered']} delivered, "
                     f"{fig['merged']} merged, 0 both, 0 neither")
    for key, row in sorted(fig.get("latency", {}).items()):
        parts.append(f"{key}: {row['count']} events, max {row['max_ps']} ps, closest to the "
                     f"target {row['worst_ps']} of {row['target_ps']} ps "
                     f"({row['max_of_target']:.2f})")
    with capsys.disabled():
        print(f"\n[make test] xtrig top bench, {build} {case}: " + "; ".join(parts))


def _params():
    for build in CASES:
        for case in CASES[build] + (ALONE if build != "p16c1" else []):
            marks = []
            if (build, case) in KNOWN_FAILURES:
                marks.append(pytest.mark.xfail(strict=True,
                                               reason=KNOWN_FAILURES[(build, case)]))
            yield pytest.param(build, case, id=f"{build}-{case}", marks=marks)


@pytest.mark.parametrize("build,case", list(_params()))
def test_top(build, case, capsys):
    result = outcome(build, tests=[case] if case in ALONE else None)
    cmn_runner.check_outcome(result, case)
    if case in ("port_reset_in_operation", "port_reset_short_pulse", "port_reset_held_pin"):
        fig = result["figures"].get(case)
        assert fig, f"{case} wrote no figures"
        fates = fig["fates"]
        with capsys.disabled():
            print(f"\n[make test] xtrig top bench, {build} {case}: {fig['resets']} port resets; "
                  f"{sum(fates.values())} events: {fates.get('delivered', 0)} delivered, "
                  f"{fates.get('merged', 0)} merged, {fates.get('discarded', 0)} discarded by "
                  "a reset as specified, 0 both")
    if case == "commit_under_traffic":
        fig = result["figures"].get(case)
        assert fig, f"{case} wrote no figures"
        with capsys.disabled():
            print(f"\n[make test] xtrig top bench, {build} {case}: {fig['landings']} COMMITs "
                  f"landed during traffic, {fig['landings_with_event']} with a port event in "
                  "the last cycle under the old set or the first under the new; no output "
                  "from a mix (every output compared with the model)")
    if case in RANDOM:
        fig = result["figures"].get(case)
        assert fig, f"{case} wrote no figures"
        assert fig["events"] > 0 and fig["latency"], f"{case}: nothing measured"
        _print_figures(build, case, fig, capsys)


def test_power_up_second_seed():
    cmn_runner.check_outcome(outcome("default", POWER_UP_SEED, ["identification_and_registers"]),
                             "identification_and_registers")
