"""Report reader of make pnr: reads the stock flow's metrics and fails on a routing violation or
on negative setup or hold slack. The flow's timer holds both corners (WC and BC), so each
slack is the worst over the two. A missing file or metric fails too."""

import json
import sys
from pathlib import Path

# (stage file, metric, what it is, pass rule)
CHECKS = [
    ("5_2_route.json", "detailedroute__route__drc_errors", "routing DRC violations",
     lambda value: value == 0),
    ("6_report.json", "finish__timing__setup__ws", "worst setup slack, ps",
     lambda value: value >= 0),
    ("6_report.json", "finish__timing__setup__tns", "total negative setup slack, ps",
     lambda value: value >= 0),
    ("6_report.json", "finish__timing__hold__ws", "worst hold slack, ps",
     lambda value: value >= 0),
    ("6_report.json", "finish__timing__hold__tns", "total negative hold slack, ps",
     lambda value: value >= 0),
]
# Shown, not judged.
FIGURES = [
    ("6_report.json", "finish__timing__fmax", "fmax, Hz"),
    ("6_report.json", "finish__design__instance__count__stdcell", "standard cells"),
    ("6_report.json", "finish__design__instance__area", "instance area, um2"),
]


def main(work_home: str) -> int:
    logs = Path(work_home) / "logs" / "asap7" / "survey_probe" / "base"
    failed = False
    metrics = {}
    for stage_file, key, what, *rule in CHECKS + FIGURES:
        if stage_file not in metrics:
            path = logs / stage_file
            if not path.is_file():
                print(f"FAIL missing flow report {path}")
                return 1
            metrics[stage_file] = json.loads(path.read_text())
        value = metrics[stage_file].get(key)
        if not isinstance(value, (int, float)):
            print(f"FAIL {what}: metric {key} missing from {stage_file}")
            failed = True
            continue
        verdict = ("pass" if rule[0](value) else "FAIL") if rule else "info"
        failed |= verdict == "FAIL"
        print(f"{verdict:4} {what}: {value}")
    print("make pnr: " + ("FAILED" if failed else "passed"))
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 2:
        sys.exit("usage: pnr_report.py <flow work folder>")
    sys.exit(main(sys.argv[1]))
