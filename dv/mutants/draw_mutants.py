#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, and each drawn line gets the first
operator of operators.txt that applies to it. Rows already in the table are
kept; a later draw only adds rows for files that the table does not cover.
A draw with --since covers the lines changed after that commit instead, in
files with rows too, and leaves out lines that already have a row.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
HEADER = ("# Deliberate test bugs: each row is one planted fault, applied to a copy of the RTL\n"
          "# and run against the named test. Columns: id, unit, file, line, kind, operator,\n"
          "# old text, new text, test. The test is a test name, eqy:<module> for a row\n"
          "# proved equivalent by prove_equiv.sh, or WAIVED (reason in README.rst).\n")

CONTROL_WORDS = re.compile(r"\b(if|case|state|valid|ready|req|gnt|grant|full|empty|enable|_en|"
                           r"start|stop|busy|pending|error|err|last|ack|sel|slot)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|import|input|output|inout|logic|localparam|parameter|typedef|module|"
                  r"endmodule|function|endfunction|end|begin|assign\s+\w+\s*=\s*'0;|\)|\}|.*LGN_)")


def load_operators():
    ops = []
    for line in (HERE / "operators.txt").read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        name, pattern, repl = line.split("\t")
        ops.append((name, re.compile(pattern), repl))
    return ops


def candidates(files, ops):
    rows = []
    for path in files:
        in_assert = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            if "`ifndef SYNTHESIS" in text or "assert property" in text:
                in_assert = True
            if in_assert:
                if "`endif" in text or ";" in text:
                    in_assert = False if "`endif" in text else in_assert
                continue
            if not code.strip() or SKIP.match(code):
                continue
            for name, pattern, repl in ops:
                if pattern.search(code):
                    new = pattern.sub(repl, code, count=1) + text[len(code):]
                    kind = "control" if CONTROL_WORDS.search(code) else "data"
                    rows.append((path, number, kind, name, text, new))
                    break
    return rows


def changed_lines(path, since):
    blame = subprocess.run(["git", "blame", "-s", f"{since}..HEAD", "--", str(path)], cwd=ROOT,
                           capture_output=True, check=True, text=True).stdout
    return {n for n, text in enumerate(blame.splitlines(), 1) if not text.startswith("^")}


def shuf(items, count, seed):
    work = HERE / ".draw"
    work.mkdir(exist_ok=True)
    source = work / "source"
    source.write_bytes((seed.encode() * (1 + (1 << 20) // len(seed)))[: 1 << 20])
    listing = work / "items"
    listing.write_text("\n".join(items) + "\n")
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(listing)],
                         capture_output=True, check=True, text=True).stdout
    source.unlink()
    listing.unlink()
    work.rmdir()
    return out.split("\n")[:count]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--units", required=True,
                        help="unit=file1,file2;unit=... (RTL files relative to the repository)")
    parser.add_argument("--tests", required=True,
                        help="file=test;... the test each file's mutants run against")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="lourdes")
    parser.add_argument("--since", help="draw from the lines changed after this commit")
    args = parser.parse_args()

    ops = load_operators()
    unit_of = {}
    for item in args.units.split(";"):
        unit, files = item.split("=")
        for name in files.split(","):
            unit_of[name] = unit
    tests = dict(item.split("=") for item in args.tests.split(";"))

    existing = TABLE.read_text().splitlines() if TABLE.exists() else []
    table_rows = [line.split("\t") for line in existing if line and not line.startswith("#")]
    covered = {row[2] for row in table_rows}
    if args.since:
        files = [ROOT / name for name in unit_of]
    else:
        files = [ROOT / name for name in unit_of if name not in covered]
    if not files:
        print("every file is covered by the table already")
        return 0
    rows = candidates(files, ops)
    if args.since:
        taken = {(row[2], int(row[3])) for row in table_rows}
        changed = {path: changed_lines(path, args.since) for path in files}
        rows = [r for r in rows if r[1] in changed[r[0]]
                and (str(r[0].relative_to(ROOT)), r[1]) not in taken]
    keyed = {f"{r[0].relative_to(ROOT)}:{r[1]}": r for r in rows}
    control = sorted(k for k, r in keyed.items() if r[2] == "control")
    data = sorted(k for k, r in keyed.items() if r[2] == "data")
    half = args.count // 2
    picked = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + "-data")

    # Ids go on from the highest, because a row that left the table keeps its id
    next_id = 1 + max((int(row[0][1:]) for row in table_rows), default=0)
    out = existing if existing else HEADER.rstrip("\n").split("\n")
    for key in picked:
        path, number, kind, op, old, new = keyed[key]
        rel = str(path.relative_to(ROOT))
        unit = unit_of[rel]
        out.append("\t".join([f"M{next_id:02d}", unit, rel, str(number), kind, op,
                              old.strip(), new.strip(), tests[rel]]))
        next_id += 1
    TABLE.write_text("\n".join(out) + "\n")
    print(f"added {len(picked)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
