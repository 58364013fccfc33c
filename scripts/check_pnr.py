#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

# Metrics that the flow writes at the end of routing and of the final report.
# Its slack figures are the worst over the WC and BC corners.
CHECKS = [
    ("finish__timing__setup__ws", lambda value: value >= 0, "setup slack"),
    ("finish__timing__hold__ws", lambda value: value >= 0, "hold slack"),
    ("globalroute__design__violations", lambda value: value == 0, "global route violations"),
    ("detailedroute__route__drc_errors", lambda value: value == 0, "router DRC violations"),
    ("detailedroute__antenna__violating__nets", lambda value: value == 0, "antenna violations"),
]

# Slacks per corner on the routed design with extracted parasitics, from
# syn/final_timing.tcl.
CORNER_SLACK = re.compile(r"^final_timing: (\w+) (setup|hold) slack (-?[\d.]+)$", re.M)
CORNER_CHECKS = [(corner, check) for corner in ("WC", "BC") for check in ("setup", "hold")]

# Error lines of OpenROAD, Yosys and Tcl. A step that failed on a rerun leaves
# the reports of the earlier run in place, and only its log tells.
ERROR = re.compile(r"^(\[ERROR [A-Z]+-\d+\]|ERROR: |Error: )", re.M)


def main():
    log_dir = Path(sys.argv[1])
    metrics = {}
    for path in sorted(log_dir.glob("*.json")):
        metrics.update(json.loads(path.read_text()))

    failed = False
    logs = sorted(log_dir.glob("*.log"))
    refused = [path.name for path in logs if "STA-1140" in path.read_text(errors="replace")]
    if not logs:
        print(f"FAIL   Liberty read at every corner: no logs in {log_dir}")
        failed = True
    elif refused:
        print(f"FAIL   Liberty read at every corner: STA-1140 in {', '.join(refused)}")
        failed = True
    else:
        print(f"PASS   Liberty read at every corner: no STA-1140 in {len(logs)} logs")

    stopped = [path.name for path in logs if ERROR.search(path.read_text(errors="replace"))]
    if not logs or stopped:
        print(f"FAIL   every step ended without error: errors in {', '.join(stopped) or 'no log'}")
        failed = True
    else:
        print(f"PASS   every step ended without error: no error line in {len(logs)} logs")

    timing_log = log_dir / "6_timing.log"
    text = timing_log.read_text(errors="replace") if timing_log.is_file() else ""
    slacks = {(corner, check): float(value) for corner, check, value in CORNER_SLACK.findall(text)}
    for corner, check in CORNER_CHECKS:
        meaning = f"{check} slack at {corner}, extracted parasitics"
        if (corner, check) not in slacks or "final_timing: done" not in text:
            print(f"FAIL   {meaning}: not found in {timing_log}")
            failed = True
        elif slacks[(corner, check)] >= 0:
            print(f"PASS   {meaning}: {slacks[(corner, check)]}")
        else:
            print(f"FAIL   {meaning}: {slacks[(corner, check)]}")
            failed = True

    for name, passes, meaning in CHECKS:
        if name not in metrics:
            print(f"FAIL   {meaning}: {name} not found in {log_dir}")
            failed = True
        elif passes(metrics[name]):
            print(f"PASS   {meaning}: {metrics[name]}")
        else:
            print(f"FAIL   {meaning}: {metrics[name]}")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
