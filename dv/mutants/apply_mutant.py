#!/usr/bin/env python3
"""Finds the line of a mutant row and writes the mutated copy of its file.

Usage: apply_mutant.py FILE LINE OLD NEW [OUT]

The row's line is LINE when that line reads OLD (surrounding blanks aside).
Otherwise OLD is looked up by its text: a single match is taken, and of
several matches the one nearest LINE is taken when no other match is as
near. Prints the line number used and, when it is not LINE, how it was
found. With OUT, writes FILE to OUT with that line replaced by NEW, keeping
the line's indent. Exits 1 when the line cannot be found.
"""
import sys


def locate(lines, line, old):
    if 0 < line <= len(lines) and lines[line - 1].strip() == old:
        return line, ""
    hits = [n + 1 for n, text in enumerate(lines) if text.strip() == old]
    if len(hits) == 1:
        return hits[0], "found by its text"
    if len(hits) > 1:
        hits.sort(key=lambda n: abs(n - line))
        if abs(hits[0] - line) < abs(hits[1] - line):
            return hits[0], "nearest of %d matches" % len(hits)
        return None, "%d matches, none nearest" % len(hits)
    return None, "text not found"


def main():
    if len(sys.argv) not in (5, 6):
        sys.exit(__doc__)
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    lines = open(path).read().split("\n")
    found, how = locate(lines, line, old)
    if found is None:
        print("GONE line changed (%s)" % how)
        sys.exit(1)
    print(found if not how else "%d %s" % (found, how))
    if len(sys.argv) == 6:
        text = lines[found - 1]
        lines[found - 1] = text[: len(text) - len(text.lstrip())] + new
        open(sys.argv[5], "w").write("\n".join(lines))


if __name__ == "__main__":
    main()
