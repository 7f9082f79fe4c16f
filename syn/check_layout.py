#!/usr/bin/env python3
"""Reads the reports of one layout run and fails unless every net is routed,
the router left no DRC violation and setup and hold meet at both corners."""
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")


def fail(message):
    print(f"layout check: {message}")
    sys.exit(1)


def main():
    if len(sys.argv) != 3:
        fail("usage: check_layout.py WORK_HOME UNIT")
    work, unit = Path(sys.argv[1]), sys.argv[2]
    log = work / "logs/asap7/lourdes" / unit / "6_report.log"
    drc = work / "reports/asap7/lourdes" / unit / "5_route_drc.rpt"
    if not log.is_file():
        fail(f"{unit}: no final report {log}")
    text = log.read_text(errors="replace")

    slack = {}
    for corner, check, ws, tns in re.findall(
            r"^layout-figure (\w+) (setup|hold) ws (\S+) tns (\S+)$", text, re.M):
        try:
            slack[corner, check] = (float(ws), float(tns))
        except ValueError:
            fail(f"{unit}: unparsed slack at {corner} {check}: {ws} {tns}")
    missing = [f"{c} {k}" for c in CORNERS for k in ("setup", "hold") if (c, k) not in slack]
    if missing:
        fail(f"{unit}: no slack for {', '.join(missing)}")

    cells = re.search(r"^layout-figure cells (\d+) macros (\d+)$", text, re.M)
    nets = re.search(r"^layout-figure nets routed (\d+) open (\d+)$", text, re.M)
    area = re.findall(r"^Design area ([0-9.]+) um\^2 ([0-9.]+)% utilization", text, re.M)
    if not cells or not nets or not area:
        fail(f"{unit}: the final report lacks the cell count, net count or design area")

    # The router writes one entry per violation, each under a line naming its type
    if not drc.is_file():
        fail(f"{unit}: no DRC report {drc}")
    lines = [line for line in drc.read_text(errors="replace").splitlines() if line.strip()]
    violations = sum(1 for line in lines if line.startswith("violation type"))
    if lines and not violations:
        fail(f"{unit}: unparsed DRC report {drc}")

    routed, unrouted = int(nets.group(1)), int(nets.group(2))
    figures = [f"{unit}: cells {cells.group(1)} macros {cells.group(2)}",
               f"area {float(area[-1][0]):.0f} um2 ({area[-1][1]}%)"]
    for corner in CORNERS:
        for check in ("setup", "hold"):
            ws, tns = slack[corner, check]
            figures.append(f"{corner} {check} {ws:.1f}/{tns:.1f} ps")
    figures.append(f"DRC {violations}, nets {routed} routed {unrouted} open")

    met = (violations == 0 and unrouted == 0 and routed > 0
           and all(ws >= 0 for ws, _ in slack.values()))
    print(", ".join(figures) + (": met" if met else ": missed"))
    sys.exit(0 if met else 1)


if __name__ == "__main__":
    main()
