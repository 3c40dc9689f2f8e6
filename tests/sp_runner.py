"""Shared build-and-run helper for the cocotb benches (Verilator, assertions on, random init)."""

import os
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parent.parent
# SP_RTL_DIR runs the benches on a copy of the RTL (make mutants applies its faults to copies).
RTL = Path(os.environ.get("SP_RTL_DIR", str(REPO / "rtl")))
# SP_RTL_ASSERT=0 compiles the RTL's own assertions out (-DSYNTHESIS) and binds no property
# module, so that only the bench can catch a fault (make mutants).
RTL_ASSERT = os.environ.get("SP_RTL_ASSERT", "1") != "0"
MODELS = REPO / "tests" / "models"
FORMAL = REPO / "formal"
# SP_COVERAGE=1 builds every bench with Verilator line and user coverage and records each run's
# coverage data and cover-point database (make coverage); its builds have their own root.
COVERAGE = os.environ.get("SP_COVERAGE", "0") not in ("", "0")
if COVERAGE:
    os.environ.setdefault("SP_BUILD_ROOT", str(REPO / "build" / "coverage"))
# SP_BUILD_ROOT moves every bench build elsewhere, so that parallel runs do not share builds.
BUILD = Path(os.environ.get("SP_BUILD_ROOT", str(REPO / "build")))
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]
# cocotb's own start-up entries, then the one that exports the cover points at the end.
GPI_ENTRIES = ["cocotb_tools._coverage:start_cocotb_library_coverage", "cocotb.logging:_configure",
               "cocotb._init:init_package_from_simulation", "sp_runner:export_cover_points_at_exit",
               "cocotb.regression:_run_regression"]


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
            + (read_file_list(FORMAL / "bind.f") if RTL_ASSERT else []))


def export_cover_points_at_exit():
    """Inside the simulator: write the cocotb-coverage database to SP_COVER_DB at exit."""
    import atexit  # pylint: disable=import-outside-toplevel

    from cocotb_coverage.coverage import coverage_db  # pylint: disable=import-outside-toplevel

    atexit.register(lambda: coverage_db.export_to_yaml(os.environ["SP_COVER_DB"]))


def run_bench(bench: str, toplevel: str, test_module: str, parameters=None,
              seed: int = 1, sources=None, testcase=None, build_name=None):
    """Build `toplevel` once per parameter set into build/<bench>[...] and run `test_module`."""
    parameters = dict(parameters or {})
    build_dir = BUILD / (build_name or bench)
    run_name = f"{testcase or test_module}.seed{seed}"
    plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    extra_env = {}
    if COVERAGE:
        # One data file per run, merged by make coverage.
        for stale in (build_dir / f"{run_name}.coverage.dat", build_dir / f"{run_name}.cover.yml"):
            stale.unlink(missing_ok=True)
        plusargs.append(f"+verilator+coverage+file+{build_dir / f'{run_name}.coverage.dat'}")
        extra_env = {"PYGPI_USERS": ",".join(GPI_ENTRIES),
                     "SP_COVER_DB": str(build_dir / f"{run_name}.cover.yml")}
    runner = get_runner("verilator")
    runner.build(
        sources=[str(s) for s in (list(sources) + (read_file_list(FORMAL / "bind.f") if RTL_ASSERT
                                                   else []) if sources else rtl_sources())],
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
        ] + (COVERAGE_ARGS if COVERAGE else []) + ([] if RTL_ASSERT else ["-DSYNTHESIS"]),
        always=False,
    )
    runner.test(
        hdl_toplevel=toplevel,
        test_module=test_module,
        test_dir=str(Path(__file__).resolve().parent / bench),
        build_dir=str(build_dir),
        seed=seed,
        testcase=testcase,
        results_xml=str(build_dir / f"{run_name}.result.xml"),
        plusargs=plusargs,
        extra_env=extra_env,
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
