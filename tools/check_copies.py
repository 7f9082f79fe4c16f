#!/usr/bin/env python3
"""Counts the kept copies of registers in a netlist of gatesyn.

Usage: check_copies.py NETLIST TOP LIST

LIST holds lines "TOP REGISTER COPIES". A register bit is a flip-flop
instance named REGISTER[k]... (the first index is the copy), as gatesyn names
registers after their source. Exits 1 when a listed register has fewer
copies than listed, when the netlist holds no flip-flops, or when it cannot
be read. A top that the list does not name is reported and passes.
"""
import re
import sys
from collections import defaultdict

INSTANCE = re.compile(r"^\s*(\S+)\s+\\?(\S+)\s*\(")


def main():
    if len(sys.argv) != 4:
        sys.exit(__doc__)
    netlist, top, listing = sys.argv[1:]
    expected = []
    for line in open(listing):
        words = line.split("#")[0].split()
        if not words:
            continue
        if len(words) != 3 or not words[2].isdigit():
            print(f"copies: cannot read line of {listing}: {line.strip()}")
            return 1
        if words[0] == top:
            expected.append((words[1], int(words[2])))
    if not expected:
        print(f"copies: no registered copies are listed for {top}")
        return 0

    patterns = {name: re.compile(r"(?:^|[./])" + re.escape(name) + r"\[(\d+)\]") for name, _ in expected}
    bits = {name: defaultdict(int) for name, _ in expected}
    flops = 0
    with open(netlist) as handle:
        for line in handle:
            match = INSTANCE.match(line)
            if not match or "DFF" not in match.group(1):
                continue
            flops += 1
            instance = match.group(2)
            for name, pattern in patterns.items():
                hit = pattern.search(instance)
                if hit:
                    bits[name][int(hit.group(1))] += 1
    if flops == 0:
        print(f"copies: no flip-flops found in {netlist}")
        return 1

    failed = 0
    for name, copies in expected:
        counts = bits[name]
        kept = sorted(counts)
        if counts:
            spread = f"{min(counts.values())} to {max(counts.values())} bits each"
        else:
            spread = "no bits"
        state = "ok" if len(kept) >= copies and kept == list(range(len(kept))) else "MISSING"
        failed += state != "ok"
        print(f"copies: {name:22} {len(kept):3d} of {copies:3d} kept, {spread}  {state}")
    print(f"copies: {len(expected) - failed} of {len(expected)} registers keep all their copies")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
