#!/usr/bin/env python3
"""Check a routed block: every net routed, no DRC violation, no negative slack at any corner."""
import json
import pathlib
import re
import sys

work = pathlib.Path(sys.argv[1])
block = work.name
logs = work / "logs" / "asap7" / block / "base"
reports = work / "reports" / "asap7" / block / "base"
problems = []

metrics = json.loads((logs / "6_report.json").read_text())
print(f"{block}: {metrics.get('finish__design__instance__count__stdcell', '?')} cells, "
      f"{metrics.get('finish__design__instance__count__macros', '?')} macros")

drc = reports / "5_route_drc.rpt"
if not drc.exists():
    problems.append("no router DRC report")
elif drc.read_text().strip():
    problems.append("router DRC violations in 5_route_drc.rpt")

route_log = (logs / "5_2_route.log").read_text() if (logs / "5_2_route.log").exists() else ""
if not route_log:
    problems.append("no detailed routing log")
else:
    match = re.findall(r"Number of violations = (\d+)", route_log)
    if not match or int(match[-1]) != 0:
        problems.append(f"detailed routing ends with {match[-1] if match else 'unknown'} violations")

corner_log = logs / "report.log"
seen = 0
for line in corner_log.read_text().splitlines() if corner_log.exists() else []:
    if line.startswith("corner_slack"):
        _, corner, kind, slack = line.split()
        seen += 1
        print(f"{block}: {corner} {'setup' if kind == 'max' else 'hold'} slack {slack} ps")
        if slack == "none" or float(slack) < 0:
            problems.append(f"{corner} {kind} slack {slack}")
if seen != 4:
    problems.append("corner slack report incomplete")

for problem in problems:
    print(f"{block}: FAIL {problem}")
print(f"{block}: {'PASS' if not problems else 'FAIL'}")
sys.exit(1 if problems else 0)
