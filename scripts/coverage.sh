#!/usr/bin/env bash
# Coverage of the registered tests
# Usage: scripts/coverage.sh [filter]; COV_TEST_DIR names a finished PST_COVERAGE=1 run of
# scripts/run_tests.sh to report, otherwise the tests are run here first
set -u
cd "$(dirname "$0")/.."
filter="${1:-}"
build=build/coverage
cover_file=dv/sva/pst_cover_sva.sv
waivers=dv/coverage_waivers.txt
status=0

# Check the tools
for tool in verilator verilator_coverage python3 timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL coverage: $tool not found"
    exit 1
  fi
done
for file in "$cover_file" "$waivers"; do
  if [ ! -f "$file" ]; then
    echo "FAIL coverage: $file missing"
    exit 1
  fi
done

is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

# Take the data of an instrumented test run, or run the tests here
rm -rf "$build/dat" "$build/annotated"
mkdir -p "$build/dat"
tests=${COV_TEST_DIR:-}
if [ -z "$tests" ]; then
  tests=$build/test
  echo "== run the tests with coverage in $tests"
  PST_TEST_DIR=$tests PST_COVERAGE=1 scripts/run_tests.sh "$filter" >"$build/test.log" 2>&1
  grep -E "^(PASS|FAIL|KNOWN-FAIL) |passed, .* failed" "$build/test.log"
else
  echo "== coverage of the test run in $tests"
fi
if [ ! -s "$tests/tests.lst" ]; then
  echo "FAIL coverage: no test list in $tests"
  exit 1
fi

# Check that the run holds every selected test, so no partial run is reported
expected=$(cat dv/unit/*/tests.txt dv/top/tests*.txt 2>/dev/null | awk '$1 !~ /^#/ && NF {print $1}' |
  { if [ -n "$filter" ]; then grep -F -- "$filter"; else cat; fi } | sort)
if [ "$expected" != "$(awk '{print $1}' "$tests/tests.lst" | sort)" ]; then
  echo "FAIL coverage: $tests/tests.lst does not list the selected tests"
  exit 1
fi

# Keep the data of passing tests
pass=0
fail=0
known=0
while read -r name tbdir top params plusargs; do
  result=$(cat "$tests/$name.log.result" 2>/dev/null)
  if [ "$result" = pass ]; then
    if [ -s "$tests/cov/$name.dat" ]; then
      cp "$tests/cov/$name.dat" "$build/dat/$name.dat"
      pass=$((pass + 1))
      continue
    fi
    result="no coverage data written"
  fi
  if is_known "$name"; then
    echo "KNOWN-FAIL $name (${result:-not run}, listed in the known issues)"
    known=$((known + 1))
  else
    echo "FAIL $name (${result:-not run})"
    fail=$((fail + 1))
    status=1
  fi
done <"$tests/tests.lst"
echo "$pass passed, $fail failed, $known known failures"
echo "coverage below counts passing tests only"

# Merge the data files
shopt -s nullglob
dats=("$build"/dat/*.dat)
if [ ${#dats[@]} -eq 0 ]; then
  echo "FAIL coverage: no coverage data"
  exit 1
fi
echo "== merge ${#dats[@]} data files"
if ! verilator_coverage --write "$build/merged.dat" "${dats[@]}" >"$build/merge.log" 2>&1; then
  echo "FAIL coverage: merge failed, log $build/merge.log"
  exit 1
fi
verilator_coverage --annotate "$build/annotated" --annotate-all --annotate-points \
  "$build/merged.dat" >"$build/annotate.log" 2>&1 || {
  echo "FAIL coverage: annotation failed, log $build/annotate.log"
  status=1
}

# Report lines, branches and cover points
python3 - "$build/merged.dat" "$waivers" "$cover_file" <<'EOF' || status=1
import collections, glob, re, sys

merged, waiver_path, cover_path = sys.argv[1:4]
TARGET = 90.0
ok = True

# Read the exclusions
waivers = []
cover_waivers = {}
for number, text in enumerate(open(waiver_path), 1):
    text = text.strip()
    if not text or text.startswith("#"):
        continue
    fields = [field.strip() for field in text.split(" | ")]
    if len(fields) != 3 or not fields[2]:
        print(f"FAIL waiver line {number}: needs file | lines | reason")
        ok = False
        continue
    path, where, reason = fields
    if path == "cover":
        cover_waivers[where] = reason
        continue
    if where.startswith("/") and where.endswith("/") and len(where) > 2:
        pattern = re.compile(where[1:-1])
        lines = {n for n, src in enumerate(open(path), 1) if pattern.search(src)}
    elif re.fullmatch(r"\d+(-\d+)?", where):
        low, _, high = where.partition("-")
        lines = set(range(int(low), int(high or low) + 1))
    else:
        print(f"FAIL waiver line {number}: bad line field {where}")
        ok = False
        continue
    waivers.append((path, lines, reason, number))
waiver_used = collections.Counter()

# Sum the points over instances, builds and tests
points = collections.Counter()
for raw in open(merged, encoding="latin-1"):
    if not raw.startswith("C '"):
        continue
    body, _, count = raw.rstrip("\n").rpartition("' ")
    fields = dict(item.split("\x02", 1) for item in body[3:].split("\x01") if item)
    if fields.get("t") == "user":
        key = ("user", fields.get("h", ""), fields.get("o", ""))
    else:
        key = (fields.get("t"), fields.get("f"), int(fields.get("l", 0)),
               fields.get("n", ""), fields.get("o", ""), fields.get("S", ""))
    points[key] += int(count)

def span(text, first):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        low, _, high = part.partition("-")
        lines.update(range(int(low), int(high or low) + 1))
    return lines or {first}

# Find each continuous assignment, its lines and the net it drives
def assignments(path):
    found = []
    text = open(path).read().split("\n")
    number = 0
    while number < len(text):
        code = text[number].split("//")[0]
        match = re.match(r"\s*assign\s+([A-Za-z_]\w*)", code)
        if match:
            last = number
            while ";" not in text[last].split("//")[0] and last + 1 < len(text):
                last += 1
            found.append((match.group(1), set(range(number + 1, last + 2))))
            number = last
        number += 1
    return found

# Tally RTL files only
shipped = {line.strip() for line in open("rtl/pst_full.f") if line.strip().endswith(".v")}
files = sorted(set(glob.glob("rtl/*.v")) | shipped)
line_hits = {f: collections.defaultdict(lambda: True) for f in files}
branch = {f: [0, 0] for f in files}
expr = {f: [0, 0] for f in files}
expr_lines = {f: collections.defaultdict(list) for f in files}
toggles = {f: collections.defaultdict(list) for f in files}
waived = collections.Counter()
for key, count in points.items():
    kind = key[0]
    if kind == "user" or key[1] not in branch:
        continue
    _, path, first, _, comment, spanned = key
    skip = None
    for wpath, wlines, _, number in waivers:
        if wpath == path and first in wlines:
            skip = number
    if skip:
        waiver_used[skip] += 1
        waived[path] += 1
        continue
    if kind == "toggle":
        toggles[path][re.sub(r"[\[:].*", "", comment)].append(count > 0)
        continue
    if kind == "expr":
        expr[path][1] += 1
        expr[path][0] += count > 0
        expr_lines[path][first].append(count > 0)
        continue
    for line in span(spanned, first):
        line_hits[path][line] = line_hits[path][line] and count > 0
    if kind == "branch" or comment != "block":
        branch[path][1] += 1
        branch[path][0] += count > 0

# Continuous assignments: expression points where the right side has logic, else the
# toggle points of the driven net
assign_expr = {f: [0, 0] for f in files}
assign_toggle = {f: [0, 0] for f in files}
assign_count = {f: [0, 0, 0] for f in files}
have_toggle = any(toggles[f] for f in files)
for path in files:
    for net, lines in assignments(path):
        assign_count[path][0] += 1
        hits = [hit for line in lines for hit in expr_lines[path].get(line, [])]
        if hits:
            assign_count[path][1] += 1
            assign_expr[path][0] += sum(hits)
            assign_expr[path][1] += len(hits)
        elif net in toggles[path]:
            assign_count[path][2] += 1
            assign_toggle[path][0] += sum(toggles[path][net])
            assign_toggle[path][1] += len(toggles[path][net])

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0

def cell(pair):
    return f"{pair[0]:6}/{pair[1]:<6} {percent(*pair) if pair[1] else float('nan'):6.1f}"

print(f"{'file':26} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6} {'expressions':>13} {'%':>6} "
      f"{'assign expr':>13} {'%':>6} {'assign toggle':>13} {'%':>6} {'assigns':>9} {'waived':>6}")
total = {name: [0, 0] for name in ("lines", "branch", "expr", "aexpr", "atoggle")}
missing = []
short = []
for path in files:
    pairs = {
        "lines": [sum(line_hits[path].values()), len(line_hits[path])],
        "branch": branch[path],
        "expr": expr[path],
        "aexpr": assign_expr[path],
        "atoggle": assign_toggle[path],
    }
    for name, pair in pairs.items():
        total[name][0] += pair[0]
        total[name][1] += pair[1]
    note = ""
    if path not in shipped:
        note = "  not in rtl/pst_full.f"
    elif not pairs["lines"][1] and not pairs["expr"][1]:
        note = "  no coverage data"
        missing.append(path)
    else:
        below = [name for name in ("lines", "branch", "expr")
                 if pairs[name][1] and percent(*pairs[name]) < TARGET]
        if below:
            note = "  under target: " + ", ".join(below)
            short.append(path)
    counts = assign_count[path]
    print(f"{path:26} {cell(pairs['lines'])} {cell(pairs['branch'])} {cell(pairs['expr'])} "
          f"{cell(pairs['aexpr'])} {cell(pairs['atoggle'])} "
          f"{counts[1]:3}+{counts[2]:<2}/{counts[0]:<3}{waived[path]:6}{note}")
print(f"{'total':26} {cell(total['lines'])} {cell(total['branch'])} {cell(total['expr'])} "
      f"{cell(total['aexpr'])} {cell(total['atoggle'])} "
      f"{sum(c[1] for c in assign_count.values()):3}+{sum(c[2] for c in assign_count.values()):<2}"
      f"/{sum(c[0] for c in assign_count.values()):<3}{sum(waived.values()):6}")
print("assigns: continuous assignments with expression points + with toggle points only / all")
if not have_toggle:
    print("note: no toggle data, so assignments without expression points are not measured")
for path, _, reason, number in waivers:
    if not waiver_used[number]:
        print(f"note: waiver line {number} ({path}) matches no point")
for path in missing:
    print(f"FAIL {path} has no coverage data")
    ok = False
line_pct = percent(*total["lines"])
branch_pct = percent(*total["branch"])
expr_pct = percent(*total["expr"])
if line_pct < TARGET:
    print(f"FAIL line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    ok = False
if branch_pct < TARGET:
    print(f"FAIL branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")
    ok = False
if not total["expr"][1]:
    print("FAIL no expression coverage points")
    ok = False
elif expr_pct < TARGET:
    print(f"note: expression coverage {expr_pct:.1f}% is under the {TARGET:.0f}% aim, "
          "reported but not yet a pass condition")

# List the cover points of the test plan
source = open(cover_path).read()
labels = re.findall(r"^\s*(c_\w+)\s*:", source, re.M)
hits = collections.Counter()
for key, count in points.items():
    if key[0] == "user" and "u_pst_cover_sva" in key[1]:
        hits[key[2]] += count
expected = labels
print(f"{'cover point':36} {'hits':>10}")
unhit = 0
for name in expected:
    count = hits.get(name, 0)
    if not count and name in cover_waivers:
        print(f"{name:36} {count:10}  UNHIT, waived: {cover_waivers[name]}")
        continue
    print(f"{name:36} {count:10}{'' if count else '  UNHIT'}")
    unhit += count == 0
if unhit:
    print(f"FAIL {unhit} of {len(expected)} cover points unhit")
    ok = False
else:
    print(f"all {len(expected)} cover points hit")
sys.exit(0 if ok else 1)
EOF

if [ $status -eq 0 ]; then
  echo "COVERAGE PASSED"
else
  echo "COVERAGE FAILED"
fi
exit $status
