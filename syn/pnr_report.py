#!/usr/bin/env python3
"""Print the sign-off figures of one layout run and fail unless every one is met.

The arguments are the flow's reports and logs folders of the run and the file that holds the
start time of the run in seconds. The run time ends at the final report. A missing report,
section or figure is a failure, never a pass.
"""

import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"pnr report: {message}")
    sys.exit(1)


def read(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text()


def metrics(path):
    try:
        return json.loads(read(path))
    except json.JSONDecodeError:
        fail(f"unparsed metrics in {path}")


def section(text, title, path):
    lines = text.splitlines()
    if title not in lines:
        fail(f"no section '{title}' in {path}")
    return lines[lines.index(title) + 1 :]


def figure(lines, pattern, path):
    for line in lines:
        match = re.fullmatch(pattern, line.strip())
        if match:
            return match
    fail(f"no line '{pattern}' in {path}")


def main():
    if len(sys.argv) != 4:
        fail("usage: pnr_report.py REPORTS_DIR LOGS_DIR START_FILE")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])
    start_path = Path(sys.argv[3])
    try:
        started = int(read(start_path).strip())
    except ValueError:
        fail(f"unparsed start time in {start_path}")

    signoff_path = reports / "6_signoff.rpt"
    signoff = read(signoff_path)
    routed = section(signoff, "routed nets", signoff_path)
    nets = int(figure(routed, r"nets (\d+)", signoff_path)[1])
    unrouted = int(figure(routed, r"unrouted (\d+)", signoff_path)[1])
    if nets == 0:
        fail(f"no signal net in {signoff_path}")

    # the router's own count, and the violations listed in its report
    route_path = logs / "5_2_route.json"
    route = metrics(route_path)
    drc = route.get("detailedroute__route__drc_errors")
    if not isinstance(drc, int):
        fail(f"no DRC count in {route_path}")
    drc_path = reports / "5_route_drc.rpt"
    listed = sum(1 for line in read(drc_path).splitlines() if line.startswith("violation type:"))
    if listed != drc:
        fail(f"{drc_path} lists {listed} violations where the router counts {drc}")

    final_path = logs / "6_report.json"
    final = metrics(final_path)
    cells = final.get("finish__design__instance__count__stdcell")
    macros = final.get("finish__design__instance__count__macros")
    if not isinstance(cells, int) or not isinstance(macros, int):
        fail(f"no cell count in {final_path}")
    area = final.get("finish__design__instance__area")
    if not isinstance(area, (int, float)):
        fail(f"no area in {final_path}")

    slacks = section(signoff, "worst slack", signoff_path)
    worst = {}
    for corner in CORNERS:
        match = figure(slacks, rf"corner {corner} setup (-?[\d.]+) hold (-?[\d.]+)", signoff_path)
        worst[corner] = (float(match[1]), float(match[2]))

    print(f"cells: {cells} standard cells, {macros} macros")
    print(f"area: {area:.0f} um2 of cells and macros")
    print(f"nets routed: {nets - unrouted} of {nets}")
    print(f"router DRC violations: {drc}")
    for corner in CORNERS:
        setup, hold = worst[corner]
        print(f"corner {corner}: worst setup slack {setup:.1f} ps, worst hold slack {hold:.1f} ps")
    print(f"run time: {(final_path.stat().st_mtime - started) / 60:.1f} min")

    missed = []
    if unrouted:
        missed.append(f"{unrouted} nets unrouted")
    if drc:
        missed.append(f"{drc} DRC violations")
    for corner in CORNERS:
        setup, hold = worst[corner]
        if setup < 0:
            missed.append(f"negative setup slack at {corner}")
        if hold < 0:
            missed.append(f"negative hold slack at {corner}")
    if missed:
        fail("missed: " + ", ".join(missed))
    print("pnr report: met")


if __name__ == "__main__":
    main()
