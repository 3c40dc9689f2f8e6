"""pytest side of the snap benches: one build per parameter set, one simulation per build,
each cocotb test reported as its own pytest case."""

import os
from pathlib import Path

import pytest

import cmn_runner

TESTS = Path(__file__).resolve().parent.parent
REPO = TESTS.parent.parent
RTL = TESTS.parent / "rtl"
MODELS = REPO / "common" / "tests" / "models" / "models.f"


def sources(bench_sv, extra=()):
    """The block's file list (SNAP_RTL_F names another, e.g. of a copy of the RTL with a
    planted fault), the macro models, the bench's own SystemVerilog."""
    file_list = Path(os.environ.get("SNAP_RTL_F", str(RTL / "snap_chain.f")))
    files = cmn_runner.read_file_list(file_list) + cmn_runner.read_file_list(MODELS)
    return files + [Path(f) for f in extra] + [Path(bench_sv)]


class Entry:
    """Builds and runs one bench folder's builds on first use, caching the outcomes."""

    def __init__(self, here: Path, toplevel: str, module: str, builds: dict, seed: int):
        self.here = here
        self.toplevel = toplevel
        self.module = module
        self.builds = builds  # name -> (parameters, extra sources, environment)
        self.seed = seed
        self.outcomes = {}
        self.figures = {}

    def outcome(self, build: str, seed=None, tests=None) -> dict:
        seed = self.seed if seed is None else seed
        key = (build, seed, tuple(tests or ()))
        if key not in self.outcomes:
            parameters, extra, env = self.builds[build]
            build_dir = cmn_runner.build(f"snap/{self.here.name}_{build}", self.toplevel,
                                         sources(self.here / f"{self.toplevel}.sv", extra),
                                         parameters=parameters)
            figures = build_dir / f"figures_{self.module}_{build}_{seed}.txt"
            figures.unlink(missing_ok=True)
            run_env = {"PYTHONPATH": os.pathsep.join([str(self.here), str(TESTS)]),
                       "SNAP_BUILD": build, "SNAP_FIGURES": str(figures)}
            run_env.update(env)
            self.outcomes[key] = cmn_runner.run(build_dir, self.toplevel, self.module,
                                                self.here, seed, f"{self.module}_{build}",
                                                testcase=tests, extra_env=run_env)
            lines = figures.read_text().splitlines() if figures.exists() else []
            self.figures[key] = [line.split("\t", 1) for line in lines]
        return self.outcomes[key]

    def check(self, build: str, case: str, capsys, tests, needs_figures=False, seed=None):
        """The case passed; its figure lines are printed; a case that measures a figure and
        wrote none fails."""
        seed = self.seed if seed is None else seed
        outcome = self.outcome(build, seed, tests)
        cmn_runner.check_outcome(outcome, case)
        lines = [text for name, text in self.figures[(build, seed, tuple(tests or ()))]
                 if name == case]
        with capsys.disabled():
            for text in lines:
                print("\n" + text, end="")
        assert lines or not needs_figures, f"{case} wrote no figures"

    def params(self, cases: dict, known_failures: dict):
        """pytest parameters: (build, case) for every case of every build, the known
        failures marked strict xfail with their reasons."""
        out = []
        for build, names in cases.items():
            for case in names:
                marks = []
                if (build, case) in known_failures:
                    marks.append(pytest.mark.xfail(strict=True,
                                                   reason=known_failures[(build, case)]))
                out.append(pytest.param(build, case, id=f"{build}-{case}", marks=marks))
        return out
