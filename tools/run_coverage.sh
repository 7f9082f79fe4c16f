#!/usr/bin/env bash
# Line, branch and user cover point coverage of rtl/ over the Verilator test lists.
# Usage: run_coverage.sh BUILD_DIR JOBS LIST...
set -u
build=$1; jobs=$2; shift 2
mkdir -p "$build"
command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }

# Every row with coverage models
COVERAGE=1 tools/run_tests.sh verilator "$build" "$jobs" "$@"
tests_rc=$?

# A row that wrote no database did not run to its end
missing=0
while read -r name rest; do
  if [ ! -s "$build/$name/coverage.dat" ]; then
    echo "coverage: no database from $name"
    missing=$((missing + 1))
  fi
done < "$build/rows.txt"

# Merge and report
rm -f "$build/merged.dat"
find "$build" -mindepth 2 -maxdepth 2 -name coverage.dat | sort > "$build/databases.txt"
[ -s "$build/databases.txt" ] || { echo "coverage: no databases"; exit 1; }
xargs verilator_coverage --write "$build/merged.dat" < "$build/databases.txt" || { echo "coverage: merge failed"; exit 1; }
python3 - "$build/merged.dat" 90 > "$build/report.txt" <<'PY'
import collections, re, sys

path, target = sys.argv[1], float(sys.argv[2])
line_hits = collections.defaultdict(dict)
branches = collections.defaultdict(dict)
covers = collections.defaultdict(dict)
parsed = 0
with open(path, errors="replace") as database:
    for text in database:
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)\n?", text)
        if not match:
            sys.exit(f"coverage: unparsed line in {path}: {text[:120]!r}")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        count = int(match.group(2))
        source = fields["f"]
        if not source.startswith("rtl/"):
            continue
        parsed += 1
        kind = fields.get("t", "")
        key = (fields["l"], fields.get("n", ""), fields.get("o", ""))
        if kind == "branch":
            branches[source][key] = branches[source].get(key, 0) or count
        elif kind == "user":
            covers[source][key] = covers[source].get(key, 0) or count
        if kind in ("line", "branch"):
            for span in filter(None, fields.get("S", fields["l"]).split(",")):
                low, _, high = span.partition("-")
                for number in range(int(low), int(high or low) + 1):
                    line_hits[source][number] = line_hits[source].get(number, 0) or count
if parsed == 0:
    sys.exit("coverage: no points of rtl/ in the database")

def ratio(table):
    return sum(1 for count in table.values() if count), len(table)

def percent(hit, total):
    return 100.0 * hit / total if total else 100.0

rows = []
for source in sorted(set(line_hits) | set(branches) | set(covers)):
    rows.append((source, ratio(line_hits[source]), ratio(branches[source]), ratio(covers[source])))
totals = [tuple(map(sum, zip(*(row[index] for row in rows)))) for index in (1, 2, 3)]

print(f"{'file':40} {'lines':>16} {'branches':>16} {'cover points':>16}")
for source, *metrics in rows + [("total rtl/", *totals)]:
    cells = [f"{hit}/{total} {percent(hit, total):5.1f}%" for hit, total in metrics]
    print(f"{source:40} {cells[0]:>16} {cells[1]:>16} {cells[2]:>16}")
print("exclusions: none")
import glob
unseen = sorted(set(glob.glob("rtl/*.sv")) - set(line_hits) - set(branches) - set(covers))
print("rtl/ files with no coverage points (packages, or modules no testbench elaborates):")
for source in unseen:
    print(f"  {source}")

print("least covered (lines and branches together):")
ranked = sorted(rows, key=lambda row: percent(row[1][0] + row[2][0], row[1][1] + row[2][1]))
for source, lines, branch, _ in ranked[:10]:
    print(f"  {source:40} {percent(lines[0] + branch[0], lines[1] + branch[1]):5.1f}%")

line_percent, branch_percent = percent(*totals[0]), percent(*totals[1])
verdict = "met" if min(line_percent, branch_percent) >= target else "missed"
print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, target {target:.0f}% {verdict}")
sys.exit(0 if verdict == "met" else 1)
PY
report_rc=$?
cat "$build/report.txt"

echo "coverage: $(wc -l < "$build/databases.txt") databases, $missing rows without one, test runner exit $tests_rc"
[ "$tests_rc" -eq 0 ] && [ "$missing" -eq 0 ] && [ "$report_rc" -eq 0 ]
