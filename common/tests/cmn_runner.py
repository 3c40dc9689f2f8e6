"""Generic cocotb build-and-run helper: Verilator, assertions on, random initial state, seeds."""

import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parent.parent.parent
# CMN_BUILD_ROOT moves every build elsewhere, so that parallel runs do not share builds.
BUILD = Path(os.environ.get("CMN_BUILD_ROOT", str(REPO / "build")))
BUILD_JOBS = os.environ.get("CMN_BUILD_JOBS", "2")
# The runner's own make step takes its job count from here.
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(BUILD_JOBS)


def read_file_list(path: Path) -> list[Path]:
    """Source files of a .f list, relative to the list's own folder; '#' starts a comment."""
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            sources.append((path.parent / line).resolve())
    return sources


def build(build_name: str, toplevel: str, sources, parameters=None, defines=None,
          extra_args=None) -> Path:
    """Build `toplevel` from `sources` with `parameters` into BUILD/build_name; return the dir."""
    build_dir = BUILD / build_name
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in sources],
        hdl_toplevel=toplevel,
        parameters=dict(parameters or {}),
        defines=dict(defines or {}),
        build_dir=str(build_dir),
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Werror-USERFATAL", "-Werror-USERERROR",  # a failed parameter check stops the build
            "--timescale", "1ns/1ps",
            "-j", BUILD_JOBS,
        ] + list(extra_args or []),
        always=False,
    )
    return build_dir


def run(build_dir: Path, toplevel: str, test_module: str, test_dir: Path, seed: int,
        run_name: str, testcase=None, extra_env=None, plusargs=None) -> dict:
    """Run `test_module` on a built model; return each cocotb test's outcome by name.

    An outcome is "passed", "skipped" or "failed: <message>". The key "" holds the outcome of
    every test with no entry in the results (the simulation stopped before it ran).
    """
    results_xml = build_dir / f"{run_name}.seed{seed}.result.xml"
    results_xml.unlink(missing_ok=True)
    ended = "the simulation ended early"
    runner = get_runner("verilator")
    try:
        runner.test(
            hdl_toplevel=toplevel,
            hdl_toplevel_lang="verilog",
            test_module=test_module,
            test_dir=str(test_dir),
            build_dir=str(build_dir),
            seed=seed,
            testcase=testcase,
            results_xml=str(results_xml),
            plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
            + list(plusargs or []),
            extra_env=dict(extra_env or {}),
        )
    except (SystemExit, RuntimeError) as exc:
        ended = f"the simulation stopped: {exc}"
    outcome = {"": f"did not run ({ended}; an assertion failure stops the simulation)"}
    if results_xml.exists():
        for case in ElementTree.parse(results_xml).getroot().iter("testcase"):
            bad = case.find("failure")
            if bad is None:
                bad = case.find("error")
            if bad is not None:
                outcome[case.get("name")] = "failed: " + (bad.get("message") or "")
            elif case.find("skipped") is not None:
                outcome[case.get("name")] = "skipped"
            else:
                outcome[case.get("name")] = "passed"
    return outcome


def check_outcome(outcome: dict, name: str) -> None:
    """Raise AssertionError unless test `name` passed in `outcome` (a skip is no pass)."""
    result = outcome.get(name, outcome[""])
    assert result == "passed", f"{name}: {result}"
