"""Report reader of make pnr: reads the stock flow's metrics and fails on a routing violation or
on negative setup or hold slack. The flow's timer holds both corners (WC and BC) and its metrics
give each slack as the worst over the two; the finish report names the corner of the worst
setup and hold path. The port timing report gives the worst setup and hold slack of the paths
from the inputs and to the outputs at each corner. Any missing or unparsable file, section,
metric or figure fails."""

import json
import math
import re
import sys
from collections import Counter
from pathlib import Path

ROUTE = "5_2_route.json"
FINISH = "6_report.json"
FINISH_REPORT = "6_finish.rpt"
PORT_REPORT = "6_port_timing.rpt"  # written by flow/port_timing.tcl
PORT_GROUPS = ("inputs", "outputs")
CORNERS = ("WC", "BC")  # CORNERS of flow/config.mk

# (stage file, metric, what it is, pass rule)
CHECKS = [
    (ROUTE, "detailedroute__route__drc_errors", "routing DRC violations",
     lambda value: value == 0),
    (FINISH, "finish__timing__setup__ws", "worst setup slack, ps", lambda value: value >= 0),
    (FINISH, "finish__timing__setup__tns", "total negative setup slack, ps",
     lambda value: value >= 0),
    (FINISH, "finish__timing__hold__ws", "worst hold slack, ps", lambda value: value >= 0),
    (FINISH, "finish__timing__hold__tns", "total negative hold slack, ps",
     lambda value: value >= 0),
]
# Shown, not judged; still required.
FIGURES = [
    (FINISH, "finish__timing__fmax", "fmax, Hz"),
    (FINISH, "finish__design__instance__count__stdcell", "standard cells"),
    (FINISH, "finish__design__instance__count__macros", "macros"),
    # finish__design__instance__area comes twice (with and without the fill cells): ambiguous.
    (FINISH, "finish__design__instance__area__stdcell", "standard-cell area, um2"),
    (FINISH, "finish__design__instance__area__macros", "macro area, um2"),
]
# Per-corner slack metrics, if the flow writes them: finish__timing__<setup|hold>__ws__corner:<name>
PER_CORNER = re.compile(r"finish__timing__(setup|hold)__ws__corner:(\w+)$")


class ReportError(Exception):
    pass


def load_metrics(path: Path) -> tuple[dict, set]:
    """A stage's metrics and the keys that appear more than once (ambiguous)."""
    if not path.is_file():
        raise ReportError(f"missing flow report {path}")
    repeated = set()

    def pairs(items):
        counts = Counter(key for key, _ in items)
        repeated.update(key for key, count in counts.items() if count > 1)
        return dict(items)

    def no_constant(name):
        raise ValueError(f"non-numeric constant {name}")

    try:
        metrics = json.loads(path.read_text(), object_pairs_hook=pairs, parse_constant=no_constant)
    except ValueError as exc:
        raise ReportError(f"unparsable flow report {path}: {exc}") from exc
    if not isinstance(metrics, dict):
        raise ReportError(f"unparsable flow report {path}: not a metrics object")
    return metrics, repeated


def number(metrics: tuple[dict, set], key: str, stage_file: str):
    values, repeated = metrics
    if key not in values:
        raise ReportError(f"metric {key} missing from {stage_file}")
    if key in repeated:
        raise ReportError(f"metric {key} appears more than once in {stage_file}")
    value = values[key]
    if isinstance(value, bool) or not isinstance(value, (int, float)) or not math.isfinite(value):
        raise ReportError(f"metric {key} in {stage_file} is not a finite number: {value!r}")
    return value


def worst_path_corner(report: Path, delay: str, metric_ws: float) -> str:
    """Corner of the worst path in the finish report's 'report_checks -path_delay <delay>'
    section, checked against the metric's worst slack."""
    if not report.is_file():
        raise ReportError(f"missing flow report {report}")
    sections = report.read_text().split("=" * 74)
    header = f"finish report_checks -path_delay {delay}\n"
    body = [s for s in sections if s.lstrip("\n").startswith(header)]
    if len(body) != 1:
        raise ReportError(f"{report.name}: {len(body)} sections 'report_checks -path_delay "
                          f"{delay}', expected 1")
    paths, corner, starts = [], None, 0
    for line in body[0].splitlines():
        line = line.strip()
        starts += line.startswith("Startpoint:")
        if line.startswith("Corner:"):
            if not (match := re.fullmatch(r"Corner: (\w+)", line)):
                raise ReportError(f"{report.name}: unparsed line '{line}'")
            corner = match.group(1)
        elif "slack (" in line:
            match = re.fullmatch(r"(-?\d+(?:\.\d+)?)\s+slack \((MET|VIOLATED)\)", line)
            if not match or corner is None:
                raise ReportError(f"{report.name}: unparsed line '{line}' (or no corner before it)")
            paths.append((float(match.group(1)), corner))
            corner = None
    if not paths or len(paths) != starts:
        raise ReportError(f"{report.name}: {starts} paths and {len(paths)} slacks in "
                          f"'report_checks -path_delay {delay}'")
    slack, corner = min(paths)
    if abs(slack - metric_ws) > 0.01:
        raise ReportError(f"{report.name}: worst {delay} path slack {slack} differs from the "
                          f"metric {metric_ws}")
    return corner


def port_slacks(report: Path) -> dict:
    """(corner, kind, group) -> (slack, endpoint) from the port timing report; every corner,
    kind and group must be there exactly once, with a path."""
    if not report.is_file():
        raise ReportError(f"missing port timing report {report}")
    found = {}
    for line in report.read_text().splitlines():
        match = re.fullmatch(r"port_timing (\w+) (setup|hold) (inputs|outputs) "
                             r"(-?\d+(?:\.\d+)?) (\S+)", line.strip())
        if not match:
            raise ReportError(f"{report.name}: unparsed line '{line}'")
        corner, kind, group, slack, endpoint = match.groups()
        if (corner, kind, group) in found:
            raise ReportError(f"{report.name}: {corner} {kind} {group} given twice")
        found[(corner, kind, group)] = (float(slack), endpoint)
    for corner in CORNERS:
        for kind in ("setup", "hold"):
            for group in PORT_GROUPS:
                if (corner, kind, group) not in found:
                    raise ReportError(f"{report.name}: no {kind} slack of the {group} at {corner}")
    return found


def main(work_home: str) -> int:
    base = Path(work_home)
    logs = base / "logs" / "asap7" / "survey_probe" / "base"
    report = base / "reports" / "asap7" / "survey_probe" / "base" / FINISH_REPORT
    failed = False
    metrics = {}
    try:
        for stage_file in (ROUTE, FINISH):
            metrics[stage_file] = load_metrics(logs / stage_file)
    except ReportError as exc:
        print(f"FAIL {exc}")
        print("pnr report: FAILED")
        return 1
    values = {}
    for stage_file, key, what, *rule in CHECKS + FIGURES:
        try:
            value = values[key] = number(metrics[stage_file], key, stage_file)
        except ReportError as exc:
            print(f"FAIL {what}: {exc}")
            failed = True
            continue
        verdict = ("pass" if rule[0](value) else "FAIL") if rule else "info"
        failed |= verdict == "FAIL"
        print(f"{verdict:4} {what}: {value}")
    # Per corner: from the metrics where the flow writes them, judged like the merged ones.
    per_corner = sorted(key for key in metrics[FINISH][0] if PER_CORNER.match(key))
    for key in per_corner:
        kind, corner = PER_CORNER.match(key).groups()
        try:
            value = number(metrics[FINISH], key, FINISH)
        except ReportError as exc:
            print(f"FAIL {kind} slack at {corner}: {exc}")
            failed = True
            continue
        verdict = "pass" if value >= 0 else "FAIL"
        failed |= verdict == "FAIL"
        print(f"{verdict:4} worst {kind} slack at {corner}, ps: {value}")
    if not per_corner:
        print("info per-corner slack: not in the flow's metrics (each slack above is the worst "
              f"over {' and '.join(CORNERS)})")
    # Both corners analysed, and where the worst paths lie.
    try:
        if not report.is_file():
            raise ReportError(f"missing flow report {report}")
        named = set(re.findall(r"^Corner: (\w+)\s*$", report.read_text(), re.MULTILINE))
        missing = [corner for corner in CORNERS if corner not in named]
        if missing:
            raise ReportError(f"{report.name} names no corner {', '.join(missing)}")
        print(f"pass corners in the finish report: {', '.join(CORNERS)}")
        for kind, delay in (("setup", "max"), ("hold", "min")):
            metric = f"finish__timing__{kind}__ws"
            if metric not in values:
                raise ReportError(f"no {metric} to place")
            corner = worst_path_corner(report, delay, values[metric])
            print(f"info worst {kind} path: at the {corner} corner ({values[metric]} ps)")
    except ReportError as exc:
        print(f"FAIL {exc}")
        failed = True
    # The port paths, judged on their own so that the figure shows hold repair reached them.
    try:
        ports = port_slacks(report.parent / PORT_REPORT)
        for (corner, kind, group), (slack, endpoint) in sorted(ports.items()):
            verdict = "pass" if slack >= 0 else "FAIL"
            failed |= verdict == "FAIL"
            print(f"{verdict:4} worst {kind} slack of the {group} at {corner}, ps: {slack} "
                  f"({endpoint})")
    except ReportError as exc:
        print(f"FAIL {exc}")
        failed = True
    print("pnr report: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py <flow work folder>")
    sys.exit(main(sys.argv[1]))
