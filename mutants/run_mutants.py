#!/usr/bin/env python3
"""make mutants: apply each one-line fault of mutants.tsv to its own copy of the RTL and run the
one test its row names, with the RTL's assertions compiled out. `pool` lists the lines a fault
may be drawn from (the table's header gives the draw)."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
FILE_LIST = REPO / "rtl" / "survey_probe.f"
FIELDS = ["id", "file", "line", "class", "old", "new", "test", "expect"]
# The draw's units and their files; the package (types, constants), the top (wiring) and the
# shared time base (a common piece with its own tests) are outside it.
UNITS = {"sp_tap.sv": "tap", "sp_chk_req_stable.sv": "checker_bank",
         "sp_chk_gnt_lat.sv": "checker_bank", "sp_chk_order.sv": "checker_bank",
         "sp_checker_bank.sv": "checker_bank", "sp_trig_cmp.sv": "sequencer",
         "sp_trig_seq.sv": "sequencer", "sp_cfg_shadow.sv": "shadow",
         "sp_trace_ram.sv": "trace_buffer", "sp_trace_buf.sv": "trace_buffer",
         "sp_slave.sv": "slave"}
OUTSIDE = {"survey_probe_pkg.sv", "survey_probe.sv", "cmn_timebase.sv"}
SKIP = re.compile(r"^(localparam|parameter|input|output|typedef|import|module|function|"
                  r"begin|end|for \(genvar)\b|^[A-Z][A-Z0-9_]* *=|\$fatal|begin : gen_|"
                  r"\bunused")
LOGIC = re.compile(r"<=|[^=!<>]=[^=]|\bif\b|\bcase\b|\?")


def rtl_files():
    """The block's source files, from its file list, relative to the repository."""
    files = []
    for line in FILE_LIST.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            files.append((FILE_LIST.parent / line).resolve().relative_to(REPO))
    return files


def pool():
    """Lines with an assignment or a condition, outside the assertion sections and the
    elaboration-time parameter checks."""
    for rel in rtl_files():
        if rel.name in OUTSIDE:
            continue
        if rel.name not in UNITS:
            sys.exit(f"{rel}: in the file list but in no unit of the draw")
        depth = 0
        lines = (REPO / rel).read_text().splitlines()
        codes = [text.split("//", 1)[0].strip() for text in lines]
        for number, (text, code) in enumerate(zip(lines, codes), 1):
            # A parameter check whose condition spans lines ends in "begin : gen_bad_...".
            check = code.startswith("if ") and "gen_bad" in " ".join(codes[number - 1:number + 3])
            if code.startswith("`ifndef SYNTHESIS") or (depth and code.startswith("`if")):
                depth += 1
            elif depth and code.startswith("`endif"):
                depth -= 1
            elif not depth and code and not check and not SKIP.search(code) \
                    and LOGIC.search(code):
                print(f"{UNITS[rel.name]}\t{rel}\t{number}\t{text.strip()}")


def read_table(path):
    rows = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        values = line.split("\t")
        if len(values) != len(FIELDS):
            sys.exit(f"{path.name}:{number}: {len(values)} fields, expected {len(FIELDS)}")
        row = dict(zip(FIELDS, values))
        row["line"] = int(row["line"])
        if row["old"] == row["new"] or row["class"] not in ("control", "data"):
            sys.exit(f"{path.name}:{number}: no fault, or a class other than control/data")
        if row["expect"] not in ("caught", "equivalent") and \
                not re.match(r"waived \S", row["expect"]):
            sys.exit(f"{path.name}:{number}: expect is caught, equivalent or waived <reason>")
        rows.append(row)
    ids = [row["id"] for row in rows]
    if len(set(ids)) != len(ids):
        sys.exit(f"{path.name}: repeated mutant id")
    waived = [row["id"] for row in rows if row["expect"].startswith("waived")]
    if len(waived) > 2:
        sys.exit(f"{path.name}: {len(waived)} waivers, at most 2 allowed")
    return rows


def copy_rtl(dest):
    """A copy of every folder the file list reads, at the same relative place."""
    for folder in sorted({rel.parent for rel in rtl_files()}):
        shutil.copytree(REPO / folder, dest / folder, dirs_exist_ok=True)
    return dest / FILE_LIST.parent.relative_to(REPO)


def apply(row, dest):
    """Replace the row's line in the copy; the old text must be at its line, or once in the
    file if lines moved. Returns an error text, or None."""
    path = dest / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = row["line"] - 1
    if not (0 <= index < len(lines) and lines[index].strip() == row["old"]):
        found = [i for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(found) != 1:
            return f"old text not at line {row['line']} and not once in {row['file']}"
        index = found[0]
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))
    return None


def run_logged(command, cwd, log_path, timeout, env=None):
    """Run `command` in its own process group; its exit code, or None after a time-out (the
    whole group is stopped)."""
    with open(log_path, "w") as log:
        proc = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                start_new_session=True)
        try:
            return proc.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(proc.pid, signal.SIGKILL)
            proc.wait()
            return None


def run_tests(tests, work, timeout):
    """Run the named pytest tests on the RTL copy under `work`; returns (outcome, seconds)."""
    env = dict(os.environ, SP_RTL_DIR=str(work / "rtl"), SP_BUILD_ROOT=str(work / "build"),
               SP_RTL_ASSERT="0", SP_COVERAGE="0", SP_BUILD_JOBS="1")
    start = time.monotonic()
    code = run_logged([sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", *tests],
                      REPO, work / "test.log", timeout, env)
    seconds = time.monotonic() - start
    if code is None:
        return "time-out", seconds
    if code not in (0, 1):
        return f"pytest exit {code} (no test run)", seconds
    # Each bench build leaves its simulator executable; a build that stopped leaves none.
    builds = [folder for folder in (work / "build").glob("*") if folder.is_dir()]
    if not builds or not all(any(item.is_file() and item.suffix == "" and os.access(item, os.X_OK)
                                 for item in folder.iterdir()) for folder in builds):
        return "build error", seconds
    return ("survived" if code == 0 else "caught"), seconds


def run_one(job, out, timeout):
    name, tests, row = job
    work = out / name
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    copy_rtl(work)
    if row is not None:
        error = apply(row, work)
        if error:
            return name, "cannot apply: " + error, 0.0
    outcome, seconds = run_tests(tests, work, timeout)
    if row is not None and row["expect"] == "equivalent" and outcome == "survived":
        outcome = prove_equivalent(row, work, timeout)
    return name, outcome, seconds


def run(args):
    rows = read_table(args.table)
    if len(rows) != 30:
        sys.exit(f"{args.table.name}: {len(rows)} mutants, expected 30")
    controls = sum(row["class"] == "control" for row in rows)
    if controls != 15:
        sys.exit(f"{args.table.name}: {controls} control-logic mutants, expected 15")
    # Every named test first passes on the unchanged RTL with the assertions compiled out.
    by_file = {}
    for row in rows:
        by_file.setdefault(row["test"].split("::")[0], set()).add(row["test"])
    jobs = [(f"baseline_{Path(test_file).stem}", sorted(tests), None)
            for test_file, tests in sorted(by_file.items())]
    jobs += [(row["id"], [row["test"]], row) for row in rows]
    with ThreadPoolExecutor(max_workers=args.jobs) as pool_exec:
        results = dict((name, (outcome, seconds)) for name, outcome, seconds in
                       pool_exec.map(lambda job: run_one(job, args.out, args.timeout), jobs))
    failures = []
    for name, tests, row in jobs:
        outcome, seconds = results[name]
        expect = "passes" if row is None else row["expect"].split()[0]
        shown = outcome.replace("survived", "passed") if row is None else outcome
        print(f"{name:28} {shown:18} {seconds:6.0f} s  {expect:10} {' '.join(tests)}")
        if row is None:
            if outcome != "survived":
                failures.append(f"{name}: the unchanged RTL does not pass ({outcome})")
        elif expect == "caught" and outcome != "caught":
            failures.append(f"{name}: listed as caught, {outcome}")
        elif expect == "equivalent" and outcome != "proved equivalent":
            failures.append(f"{name}: listed as equivalent, {outcome}")
        elif expect == "waived" and outcome not in ("caught", "survived"):
            failures.append(f"{name}: {outcome}")
    caught = sum(results[row["id"]][0] == "caught" for row in rows)
    proved = sum(results[row["id"]][0] == "proved equivalent" for row in rows)
    print(f"mutants: {caught} of {len(rows)} caught, {proved} proved equivalent "
          f"(logs under {args.out})")
    for failure in failures:
        print("FAIL " + failure)
    print("mutants: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


def prove_equivalent(row, work, timeout):
    """Run the row's eqy proof (mutants/<id>.eqy; gold: the RTL, gate: the mutated copy)."""
    config = REPO / "mutants" / f"{row['id']}.eqy"
    if not config.exists():
        return f"{config.name} missing"
    if shutil.which("eqy") is None:
        return "missing tool: eqy"
    text = config.read_text().replace("@GOLD@", str(REPO)).replace("@GATE@", str(work))
    (work / "proof.eqy").write_text(text)
    code = run_logged(["eqy", "-f", "proof.eqy"], work, work / "proof.log", timeout)
    if code is None:
        return "eqy time-out"
    if code != 0 or "Successfully proved designs equivalent" not in \
            (work / "proof.log").read_text(errors="replace"):
        return "eqy did not prove it equivalent"
    return "proved equivalent"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("command", choices=["pool", "run"])
    parser.add_argument("--table", type=Path, default=REPO / "mutants" / "mutants.tsv")
    parser.add_argument("--out", type=Path, default=REPO / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=480, help="seconds per run")
    args = parser.parse_args()
    if args.command == "pool":
        pool()
        return 0
    if shutil.which("verilator") is None:
        sys.exit("missing tool: verilator")
    args.out = args.out.resolve()
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
