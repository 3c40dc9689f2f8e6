"""Report reader of make synth-<block>: the stock flow's synthesis and floorplan of a block at
the stated clock, before placement (ideal clock, no wires). Prints the cell count, the worst
setup and hold slack at the floorplan stage over the WC and BC corners and the worst setup
path's end points; fails on a missing report or metric and on negative setup slack."""

import json
import re
import sys
from pathlib import Path


def main(work_home: str, design: str) -> int:
    logs = Path(work_home) / "logs" / "asap7" / design / "base"
    reports = Path(work_home) / "reports" / "asap7" / design / "base"
    metrics_path = logs / "2_1_floorplan.json"
    report_path = reports / "2_floorplan_final.rpt"
    for path in (metrics_path, report_path):
        if not path.is_file():
            print(f"FAIL missing flow report {path}")
            return 1
    metrics = json.loads(metrics_path.read_text())
    failed = False
    for key, what in (("floorplan__design__instance__count__stdcell", "standard cells"),
                      ("floorplan__design__instance__count__macros", "macros"),
                      ("floorplan__timing__setup__ws", "worst setup slack at floorplan, ps"),
                      ("floorplan__timing__hold__ws", "worst hold slack at floorplan, ps")):
        value = metrics.get(key)
        if not isinstance(value, (int, float)):
            print(f"FAIL {what}: metric {key} missing from {metrics_path.name}")
            failed = True
            continue
        verdict = "info"
        if key == "floorplan__timing__setup__ws":
            verdict = "pass" if value >= 0 else "FAIL"
            failed |= value < 0
        print(f"{verdict:4} {what}: {value}")
    # The max-delay section holds the worst path of each path group; the clock's group is
    # the register-to-register one (the asynchronous group is reset recovery).
    text = report_path.read_text()
    if "report_checks -path_delay max" not in text:
        print(f"FAIL no max-delay section in {report_path.name}")
        return 1
    section = text.split("report_checks -path_delay max", 1)[1].split("report_checks", 1)[0]
    paths = re.findall(r"Startpoint: (\S+).*?Endpoint: (\S+).*?Path Group: (\S+)"
                       r".*?(-?[0-9.]+)\s+slack", section, re.S)
    clock_paths = [path for path in paths if path[2] == "core_clock"]
    if not clock_paths:
        print(f"FAIL no clock path in the max-delay section of {report_path.name}")
        return 1
    start, end, _, slack = clock_paths[0]
    print(f"info worst register path: {start} -> {end}, slack {slack} ps")
    print(f"synthesis report of {design}: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 3:
        sys.exit("usage: synth_report.py <flow work folder> <design name>")
    sys.exit(main(sys.argv[1], sys.argv[2]))
