"""Shared build-and-run helper for the cocotb benches (Verilator, assertions on, random init)."""

import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parent.parent
RTL = REPO / "rtl"
MODELS = REPO / "tests" / "models"
FORMAL = REPO / "formal"
# SP_BUILD_ROOT moves every bench build elsewhere, so that parallel runs do not share builds.
BUILD = Path(os.environ.get("SP_BUILD_ROOT", str(REPO / "build")))


def read_file_list(path: Path) -> list[Path]:
    """Source files of a .f list, relative to the list's own folder; '#' starts a comment."""
    sources = []
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            sources.append((path.parent / line).resolve())
    return sources


def rtl_sources() -> list[Path]:
    return (read_file_list(RTL / "survey_probe.f") + read_file_list(MODELS / "models.f")
            + read_file_list(FORMAL / "bind.f"))


def run_bench(bench: str, toplevel: str, test_module: str, parameters=None,
              seed: int = 1, sources=None, testcase=None, build_name=None):
    """Build `toplevel` once per parameter set into build/<bench>[...] and run `test_module`."""
    parameters = dict(parameters or {})
    build_dir = BUILD / (build_name or bench)
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in (sources or rtl_sources())],
        hdl_toplevel=toplevel,
        parameters=parameters,
        build_dir=str(build_dir),
        build_args=[
            "--assert",
            "--x-assign", "unique",
            "--x-initial", "unique",
            "-Wno-fatal",
            "-Werror-USERFATAL", "-Werror-USERERROR",  # a failed parameter check stops the build
            "-Wno-WIDTHTRUNC", "-Wno-WIDTHEXPAND",  # lint runs separately with -Wall
            "-Wno-UNUSEDPARAM", "-Wno-UNUSEDSIGNAL",
            "--timescale", "1ns/1ps",
            "-j", os.environ.get("SP_BUILD_JOBS", str(os.cpu_count() or 2)),
        ],
        always=False,
    )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(Path(__file__).resolve().parent / bench),
        build_dir=str(build_dir),
        seed=seed,
        testcase=testcase,
        results_xml=str(build_dir / f"{testcase or test_module}.seed{seed}.result.xml"),
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
    )


def run_cases(bench: str, toplevel: str, test_module: str, seed: int, build_name: str,
              parameters=None, sources=None) -> dict:
    """Run a bench whose case list runs in one simulation; return each case's outcome.

    The outcome maps a case name to "passed", "skipped" or "failed: <message>"; the key ""
    holds the outcome of every case that has no entry (the simulation stopped before it).
    """
    results_xml = BUILD / build_name / f"{test_module}.seed{seed}.result.xml"
    if results_xml.exists():
        results_xml.unlink()
    ended = "the simulation ended early"
    try:
        run_bench(bench, toplevel, test_module, parameters=parameters, seed=seed,
                  sources=sources, build_name=build_name)
    except (SystemExit, RuntimeError) as exc:
        # Failing cases are reported one by one; a failed build leaves no results.
        ended = f"the build or simulation stopped: {exc}"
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
