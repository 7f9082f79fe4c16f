#!/usr/bin/env python3
"""Worst setup slack per unit from the endpoint list of a synthesis log."""
import re
import sys
from collections import OrderedDict

PATTERN = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)")


def unit_of(path):
    parts = path.split(".")[:-1]
    if parts and parts[0] == "u_core":
        parts = parts[1:]
    instances = []
    for part in parts:
        if not re.match(r"(u|g)_", part):
            break
        instances.append(re.sub(r"\[\d+\]", "", part))
    return ".".join(instances[:3]) or "(top)"


def main():
    log = open(sys.argv[1]).read().splitlines()
    section = False
    worst = OrderedDict()
    failing = {}
    endpoints = 0
    for line in log:
        if line.startswith("=== endpoints"):
            section = True
            continue
        if line.startswith("=== ") and section:
            break
        match = PATTERN.match(line) if section else None
        if not match:
            continue
        endpoints += 1
        unit = unit_of(match.group(1))
        slack = float(match.group(2))
        worst[unit] = min(worst.get(unit, slack), slack)
        failing[unit] = failing.get(unit, 0) + (slack < 0)
    if endpoints == 0:
        print("no endpoint lines in the log")
        return 1
    print(f"{'unit':32} {'worst slack (ps)':>18} {'failing endpoints':>18}")
    for unit, slack in sorted(worst.items(), key=lambda item: item[1]):
        print(f"{unit:32} {slack:18.1f} {failing[unit]:18d}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
