#!/usr/bin/env bash
# Line, branch and cover point coverage of rtl/ from the databases of the last
# Verilator test run.
# Usage: run_coverage.sh TEST_BUILD_DIR EXCLUSIONS
set -u
build=$1; exclusions=$2
command -v verilator_coverage > /dev/null || { echo "coverage: verilator_coverage not found"; exit 1; }
[ -s "$build/rows.txt" ] || { echo "coverage: no test rows in $build, run the Verilator tests first"; exit 1; }
[ -f "$exclusions" ] || { echo "coverage: missing exclusion list $exclusions"; exit 1; }

# Every row, passed or failed, must have left its database
missing=0
: > "$build/databases.txt"
while read -r name rest; do
  if [ -s "$build/$name/coverage.dat" ]; then
    echo "$build/$name/coverage.dat" >> "$build/databases.txt"
  else
    echo "coverage: no database from $name"
    missing=$((missing + 1))
  fi
done < "$build/rows.txt"
[ -s "$build/databases.txt" ] || { echo "coverage: no databases"; exit 1; }

# Merge and report
rm -f "$build/merged.dat"
xargs verilator_coverage --write "$build/merged.dat" < "$build/databases.txt" || { echo "coverage: merge failed"; exit 1; }
python3 - "$build/merged.dat" "$exclusions" 90 > "$build/coverage_report.txt" <<'PY'
import collections, glob, re, sys

path, exclusion_path, target = sys.argv[1], sys.argv[2], float(sys.argv[3])

# Exclusions: KIND FILE POINT REASON, KIND one of line, branch and cover
excluded = {}
with open(exclusion_path) as listing:
    for number, text in enumerate(listing, 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        words = text.split(None, 3)
        if len(words) < 4 or words[0] not in ("line", "branch", "cover"):
            sys.exit(f"coverage: {exclusion_path}:{number}: expected KIND FILE POINT REASON")
        excluded[tuple(words[:3])] = words[3]
used = set()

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
            if ("branch", source, fields["l"]) in excluded:
                used.add(("branch", source, fields["l"]))
                continue
            branches[source][key] = branches[source].get(key, 0) or count
        elif kind == "user":
            if ("cover", source, fields["o"]) in excluded:
                used.add(("cover", source, fields["o"]))
                continue
            covers[source][fields["o"]] = covers[source].get(fields["o"], 0) or count
        if kind in ("line", "branch"):
            for span in filter(None, fields.get("S", fields["l"]).split(",")):
                low, _, high = span.partition("-")
                for number in range(int(low), int(high or low) + 1):
                    if ("line", source, str(number)) in excluded:
                        used.add(("line", source, str(number)))
                        continue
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

print("exclusions:" + ("" if excluded else " none"))
for (kind, source, point), reason in sorted(excluded.items()):
    print(f"  {kind} {source} {point}: {reason}")
stale = sorted(set(excluded) - used)
for kind, source, point in stale:
    print(f"coverage: exclusion {kind} {source} {point} matches no point")

unseen = sorted(set(glob.glob("rtl/*.sv")) - set(line_hits) - set(branches) - set(covers))
print("rtl/ files with no coverage points (packages, or modules no testbench elaborates):")
for source in unseen:
    print(f"  {source}")

print("least covered (lines and branches together):")
ranked = sorted(rows, key=lambda row: percent(row[1][0] + row[2][0], row[1][1] + row[2][1]))
for source, lines, branch, _ in ranked[:10]:
    print(f"  {source:40} {percent(lines[0] + branch[0], lines[1] + branch[1]):5.1f}%")

missed = [(source, name) for source in sorted(covers) for name, count in sorted(covers[source].items()) if not count]
for source, name in missed:
    print(f"coverage: cover point {name} in {source} never hit")

line_percent, branch_percent = percent(*totals[0]), percent(*totals[1])
verdict = "met" if min(line_percent, branch_percent) >= target and not missed and not stale else "missed"
print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
      f"cover points {totals[2][0]} of {totals[2][1]}, {len(stale)} stale exclusions; "
      f"target of {target:.0f}% and every cover point {verdict}")
sys.exit(0 if verdict == "met" else 1)
PY
report_rc=$?
cat "$build/coverage_report.txt"

echo "coverage: $(wc -l < "$build/databases.txt") databases, $missing rows without one"
[ "$missing" -eq 0 ] && [ "$report_rc" -eq 0 ]
