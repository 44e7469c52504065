#!/usr/bin/env python3
"""Sign-off check of a routed piece"""
import json
import pathlib
import re
import sys

NO_PATHS = 1e20


def read_json(path, problems):
    if not path.exists():
        problems.append(f"missing {path.name}")
        return {}
    return json.loads(path.read_text())


def main():
    work = pathlib.Path(sys.argv[1])
    piece = sys.argv[2] if len(sys.argv) > 2 else work.name
    logs = work / "logs" / "asap7" / piece / "base"
    reports = work / "reports" / "asap7" / piece / "base"
    problems = []
    print(f"check_pnr: {piece} in {work}")

    # Read cells and area of the final design
    final = read_json(logs / "6_report.json", problems)
    cells = final.get("finish__design__instance__count__stdcell")
    area = final.get("finish__design__instance__area")
    macros = final.get("finish__design__instance__count__macros")
    if cells is None or area is None:
        problems.append("cell count or area missing from 6_report.json")
    print(f"{piece}: {cells} cells, {macros} macros, area {area} um2")

    # Show the last figures of an unfinished run
    if not final:
        grt = logs / "5_1_grt.json"
        if grt.exists():
            metrics = json.loads(grt.read_text())
            print(f"{piece}: after global routing, WC setup WNS "
                  f"{metrics.get('globalroute__timing__setup__ws')} ps, hold WNS "
                  f"{metrics.get('globalroute__timing__hold__ws')} ps")
        for log in (logs / "5_2_route.log", logs / "5_2_route.tmp.log"):
            counts = re.findall(r"with (\d+) violations", log.read_text()) if log.exists() else []
            if counts:
                print(f"{piece}: detailed routing last reported {counts[-1]} violations")

    # Check the router's DRC count and report
    route = read_json(logs / "5_2_route.json", problems)
    drc_count = route.get("detailedroute__route__drc_errors")
    drc_report = reports / "5_route_drc.rpt"
    print(f"{piece}: {drc_count} DRC violations after detailed routing")
    if drc_count is None:
        problems.append("DRC count missing from 5_2_route.json")
    elif int(drc_count) != 0:
        problems.append(f"{drc_count} DRC violations")
    if not drc_report.exists():
        problems.append("no router DRC report")
    elif "violation" in drc_report.read_text().lower():
        problems.append("violations listed in 5_route_drc.rpt")

    # Check the routing state and both corners from the sign-off report
    signoff_log = logs / "report.log"
    lines = signoff_log.read_text().splitlines() if signoff_log.exists() else []
    if not lines:
        problems.append("no sign-off report")
    unrouted = None
    routed = None
    slacks = {}
    for line in lines:
        fields = line.split()
        if line.startswith("signoff_unrouted"):
            unrouted = int(fields[1])
        elif line.startswith("signoff_routed"):
            routed = fields[1]
        elif line.startswith("signoff_slack"):
            _, corner, kind, worst, total = fields
            slacks[(corner, kind)] = (float(worst), float(total))
    print(f"{piece}: {unrouted} unrouted nets")
    if unrouted is None or routed is None:
        problems.append("routing state missing from the sign-off report")
    elif unrouted != 0 or routed != "1":
        problems.append(f"{unrouted} unrouted nets, design_is_routed {routed}")
    for corner in ("WC", "BC"):
        for kind, name in (("max", "setup"), ("min", "hold")):
            if (corner, kind) not in slacks:
                problems.append(f"{corner} {name} slack missing")
                continue
            worst, total = slacks[(corner, kind)]
            if abs(worst) >= NO_PATHS:
                problems.append(f"{corner} {name} has no timed path")
                continue
            print(f"{piece}: {corner} {name} WNS {worst:.1f} ps, TNS {total:.1f} ps")
            if worst < 0:
                problems.append(f"{corner} {name} slack {worst:.1f} ps")

    # Add up the wall time and the peak memory of the flow steps
    seconds = 0.0
    peak = 0
    for log in sorted(logs.glob("[1-6]_*.log")):
        for match in re.finditer(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)\[h:\]min:sec.*?"
                                 r"Peak memory: (\d+)KB", log.read_text()):
            hours, minutes, secs, memory = match.groups()
            seconds += int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
            peak = max(peak, int(memory))
    print(f"{piece}: flow steps took {seconds / 60:.0f} minutes, peak memory {peak / 1e6:.1f} GB")

    for problem in problems:
        print(f"{piece}: FAIL {problem}")
    print(f"{piece}: {'PASS' if not problems else 'FAIL'}")
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
