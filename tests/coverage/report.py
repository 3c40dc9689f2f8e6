"""make coverage report: merge every bench run's Verilator coverage with verilator_coverage,
print line and branch figures for the block and per RTL file (exclusions.txt left out), and
check the verification plan's cover points against the merged cocotb-coverage databases.
Fails below the limits, on an unhit bin, on a plan item no bench defines, on a run without its
data, and on a file of the file list with no coverage."""

import fnmatch
import re
import subprocess
import sys
from pathlib import Path

import yaml

HERE = Path(__file__).resolve().parent
REPO = HERE.parent.parent
FILE_LIST = REPO / "rtl" / "survey_probe.f"
LIMIT = 90.0


def rtl_files():
    files = []
    for line in FILE_LIST.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            files.append((FILE_LIST.parent / line).resolve())
    return files


def read_exclusions():
    """Region rules (file pattern, first-line regex, last-line regex, reason) and the files
    allowed to have no coverage point, from exclusions.txt."""
    regions, no_points = [], set()
    for number, line in enumerate((HERE / "exclusions.txt").read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        kind, _, rest = line.partition(" ")
        fields = [field.strip() for field in rest.split(" | ")]
        if kind == "region" and len(fields) == 4 and fields[3]:
            regions.append((fields[0], re.compile(fields[1]), re.compile(fields[2]), fields[3]))
        elif kind == "no-points" and len(fields) == 2 and fields[1]:
            no_points.add(fields[0])
        else:
            sys.exit(f"exclusions.txt:{number}: expected 'region file | first | last | reason' "
                     "or 'no-points file | reason'")
    return regions, no_points


def excluded_lines(path, regions):
    """Line numbers of `path` inside an excluded region."""
    lines = path.read_text().splitlines()
    excluded = set()
    for pattern, first, last, _reason in regions:
        if not fnmatch.fnmatch(path.name, pattern):
            continue
        start = None
        for number, text in enumerate(lines, 1):
            if start is None and first.search(text):
                start = number
            elif start is not None and last.search(text):
                excluded.update(range(start, number + 1))
                start = None
        if start is not None:
            sys.exit(f"exclusions: region from {path.name}:{start} never ends")
    return excluded


def read_points(dat):
    """{source file: {point: (hits, lines)}} from a verilator_coverage data file. A point is
    (line, column, kind); copies of one point from several instances or parameter sets add up."""
    files = {}
    for text in dat.read_text().splitlines():
        if not text.startswith("C '"):
            continue
        key, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in key.split("\x01") if item)
        # Branch arms: both arms of every if and of every ?: (Verilator's branch points), and
        # the line points that open an arm (every case item, every else-if arm).
        branch = fields["t"] == "branch" or fields.get("o") in ("if", "else", "elsif", "case")
        point = (int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""), branch)
        lines = set()
        for part in filter(None, fields.get("S", "").split(",")):
            first, _, last = part.partition("-")
            lines.update(range(int(first), int(last or first) + 1))
        points = files.setdefault(Path(fields["f"]).resolve(), {})
        hits, old_lines = points.get(point, (0, set()))
        points[point] = (hits + int(count), old_lines | lines)
    return files


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def code_coverage(root, failures):
    runs = sorted(root.glob("*/*.result.xml"))
    if not runs:
        failures.append(f"no bench run under {root}")
        return
    data = []
    for run in runs:
        dat = run.with_name(run.name.replace(".result.xml", ".coverage.dat"))
        if not dat.exists():
            failures.append(f"{run.parent.name}/{run.name}: no coverage data")
        else:
            data.append(str(dat))
    merged = root / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(root / "annotated"), str(merged)],
                   check=True, stdout=subprocess.DEVNULL)
    covered = read_points(merged)
    regions, no_points = read_exclusions()
    totals = [0, 0, 0, 0]
    print(f"line and branch coverage, {len(data)} runs merged ({merged}; annotated sources in "
          f"{root / 'annotated'})")
    print(f"  {'file':28} {'lines':>16} {'branch arms':>16}")
    for path in rtl_files():
        skip = excluded_lines(path, regions)
        points = {point: value for point, value in covered.get(path, {}).items()
                  if point[0] not in skip}
        if not points:
            if path.name in no_points:
                print(f"  {path.name:28} no coverage points (exclusions.txt)")
            else:
                failures.append(f"{path.name}: no coverage data in any run")
            continue
        line_hits = {}
        for hits, lines in points.values():
            for number in lines - skip:
                line_hits[number] = line_hits.get(number, 0) + hits
        branch_hits = {point: hits for point, (hits, _) in points.items() if point[3]}
        figures = [sum(h > 0 for h in line_hits.values()), len(line_hits),
                   sum(h > 0 for h in branch_hits.values()), len(branch_hits)]
        totals = [a + b for a, b in zip(totals, figures)]
        line_pct, branch_pct = percent(*figures[:2]), percent(*figures[2:])
        print(f"  {path.name:28} {figures[0]:5}/{figures[1]:<5} {line_pct:5.1f}% "
              f"{figures[2]:5}/{figures[3]:<5} {branch_pct:5.1f}%")
        if line_pct < LIMIT or branch_pct < LIMIT:
            failures.append(f"{path.name}: lines {line_pct:.1f}%, branch arms "
                            f"{branch_pct:.1f}% (limit {LIMIT:.0f}%)")
        for number in sorted(number for number, hits in line_hits.items() if not hits):
            print(f"    line not hit: {path.name}:{number}")
        for point in sorted(point for point, hits in branch_hits.items() if not hits):
            print(f"    arm not hit: {path.name}:{point[0]} ({point[2]})")
    line_pct, branch_pct = percent(*totals[:2]), percent(*totals[2:])
    print(f"  {'whole block':28} {totals[0]:5}/{totals[1]:<5} {line_pct:5.1f}% "
          f"{totals[2]:5}/{totals[3]:<5} {branch_pct:5.1f}%")
    if line_pct < LIMIT or branch_pct < LIMIT:
        failures.append(f"whole block: lines {line_pct:.1f}%, branch arms {branch_pct:.1f}%")


def read_plan():
    """(plan item, cover point, bins or None for every bin) of cover_points.txt."""
    plan = []
    for number, line in enumerate((HERE / "cover_points.txt").read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = [field.strip() for field in line.split(" | ")]
        if len(fields) != 3:
            sys.exit(f"cover_points.txt:{number}: expected 'plan item | cover point | bins'")
        bins = None if fields[2] == "*" else [name.strip() for name in fields[2].split(",")]
        plan.append((fields[0], fields[1], bins))
    return plan


def plan_items():
    """The items of the plan's "Cover points" list: its bullets split at ';', without the
    remarks in parentheses."""
    lines = (REPO / "doc" / "verification.rst").read_text().splitlines()
    start = lines.index("Cover points") + 2
    text = []
    for line in lines[start:]:
        if line and not line.startswith((" ", "*")):
            break  # the next section's title
        text.append(line.strip().removeprefix("* "))
    items = re.sub(r" ?\([^)]*\)", "", " ".join(text)).split(";")
    return [" ".join(item.split()).rstrip(".") for item in items if item.strip()]


def cover_points(root, failures):
    merged = {}
    runs = sorted(root.glob("*/*.result.xml"))
    for run in runs:
        database = run.with_name(run.name.replace(".result.xml", ".cover.yml"))
        if not database.exists():
            failures.append(f"{run.parent.name}/{run.name}: no cover-point database")
            continue
        for name, item in (yaml.safe_load(database.read_text()) or {}).items():
            if "bins:_hits" not in item:
                continue
            at_least, bins = merged.setdefault(name, [1, {}])
            merged[name][0] = max(at_least, item.get("at_least", 1))
            for key, hits in item["bins:_hits"].items():
                bins[str(key)] = bins.get(str(key), 0) + hits
    print(f"cover points, {len(runs)} runs merged")
    plan = read_plan()
    documented = plan_items()
    for item in documented:
        if item not in [entry[0] for entry in plan]:
            failures.append(f"plan item '{item}' (doc/verification.rst) has no cover point in "
                            "cover_points.txt")
    for item in sorted({entry[0] for entry in plan} - set(documented)):
        failures.append(f"cover_points.txt item '{item}' is not in the plan's list")
    for item, name, wanted in plan:
        defined = merged.get(name, [1, {}])[1]
        missing = [key for key in (wanted or []) if key not in defined]
        if not defined:
            failures.append(f"plan item '{item}': no bench defines {name}")
        elif missing:
            failures.append(f"plan item '{item}': {name} has no bin {', '.join(missing)}")
    for name, (at_least, bins) in sorted(merged.items()):
        unhit = [key for key, hits in bins.items() if hits < at_least]
        print(f"  {name:40} {len(bins) - len(unhit):3}/{len(bins):<3} bins hit"
              + (f"; not hit: {', '.join(unhit)}" if unhit else ""))
        if unhit:
            failures.append(f"cover point {name}: bins not hit: {', '.join(unhit)}")


def main():
    root = Path(sys.argv[1]).resolve()
    failures = []
    code_coverage(root, failures)
    cover_points(root, failures)
    for failure in failures:
        print("FAIL " + failure)
    print("coverage: " + ("FAILED" if failures else "passed"))
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
