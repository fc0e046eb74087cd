#!/usr/bin/env bash
# Coverage run of the registered tests
# Usage: scripts/coverage.sh [filter]
set -u
cd "$(dirname "$0")/.."
filter="${1:-}"
build=build/coverage
jobs="${COV_JOBS:-3}"
cflags="${COV_CFLAGS:--O0}"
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

rm -rf "$build/dat" "$build/logs" "$build/annotated"
mkdir -p "$build/dat" "$build/logs"
declare -A built
names=()

is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

# Run one test with the seeds of run_tests.sh
run_one() {
  local name=$1 obj=$2 plusargs=$3 pa="" log="$build/logs/$1.log" rc
  [ "$plusargs" != "-" ] && pa=$(echo "$plusargs" | tr ',' ' ')
  timeout 900 "$obj/sim" +verilator+rand+reset+2 +verilator+seed+1 $pa \
    +verilator+coverage+file+"$build/logs/$name.dat" >"$log" 2>&1
  rc=$?
  echo "$rc" >"$build/logs/$name.rc"
}

# Build every testbench once per parameter set and start its tests
while read -r name tbdir top params plusargs; do
  case "$name" in '' | '#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != *"$filter"* ]] && continue
  key="$tbdir:$top:$params"
  obj="$build/${tbdir//\//_}_${top}_${params//[^A-Za-z0-9]/_}"
  if [ -z "${built[$key]:-}" ]; then
    gparams=""
    [ "$params" != "-" ] && gparams=$(echo "$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' ')
    extra=""
    grep -qE 'pst_full\.f|pst_top\.v' "$tbdir/tb.f" && extra="$cover_file"
    echo "== build $tbdir $top ($params)"
    start=$(date +%s)
    if verilator --binary --timing --assert -j 4 -O1 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique --coverage-line --coverage-user \
      -CFLAGS "$cflags" --top-module "$top" $gparams \
      -f "$tbdir/tb.f" $extra -Mdir "$obj" -o sim >"$obj.build.log" 2>&1; then
      built[$key]=ok
      echo "   built in $(($(date +%s) - start)) s"
    else
      built[$key]=fail
      echo "FAIL build $tbdir $top ($params), log $obj.build.log"
      grep -m 10 '%Error' "$obj.build.log"
      status=1
    fi
  fi
  names+=("$name|$key|$plusargs")
  if [ "${built[$key]}" = ok ]; then
    while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
    echo "   start $name"
    run_one "$name" "$obj" "$plusargs" &
  fi
done < <(cat dv/unit/*/tests.txt dv/top/tests.txt 2>/dev/null)

# Wait for the last tests
wait

if [ ${#names[@]} -eq 0 ]; then
  echo "FAIL coverage: no tests selected"
  exit 1
fi

# Sort results and keep the data of passing tests
pass=0
fail=0
known=0
for entry in "${names[@]}"; do
  IFS='|' read -r name key plusargs <<<"$entry"
  log="$build/logs/$name.log"
  if [ "${built[$key]}" != ok ]; then
    result="build failed"
  elif [ "$(cat "$build/logs/$name.rc" 2>/dev/null)" = 0 ] && grep -q "TEST PASSED" "$log" &&
    ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    if [ -s "$build/logs/$name.dat" ]; then
      mv "$build/logs/$name.dat" "$build/dat/$name.dat"
      echo "PASS $name"
      pass=$((pass + 1))
      continue
    fi
    result="no coverage data written"
  elif [ "$(cat "$build/logs/$name.rc" 2>/dev/null)" = 124 ]; then
    result="timed out"
  else
    result="failed, log $log"
  fi
  if is_known "$name"; then
    echo "KNOWN-FAIL $name ($result, listed in the known issues)"
    known=$((known + 1))
  else
    echo "FAIL $name ($result)"
    fail=$((fail + 1))
    status=1
  fi
done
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

# Tally RTL files only
shipped = {line.strip() for line in open("rtl/pst_full.f") if line.strip().endswith(".v")}
files = sorted(set(glob.glob("rtl/*.v")) | shipped)
line_hits = {f: collections.defaultdict(lambda: True) for f in files}
branch = {f: [0, 0] for f in files}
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
    for line in span(spanned, first):
        line_hits[path][line] = line_hits[path][line] and count > 0
    if kind == "branch" or comment != "block":
        branch[path][1] += 1
        branch[path][0] += count > 0

def percent(hit, total):
    return 100.0 * hit / total if total else 0.0

print(f"{'file':28} {'lines':>14} {'%':>6} {'branches':>14} {'%':>6} {'waived':>6}")
total_lines = [0, 0]
missing = []
total_branch = [0, 0]
for path in files:
    hit_lines = sum(line_hits[path].values())
    all_lines = len(line_hits[path])
    hit_branch, all_branch = branch[path]
    total_lines[0] += hit_lines
    total_lines[1] += all_lines
    total_branch[0] += hit_branch
    total_branch[1] += all_branch
    note = ""
    if path not in shipped:
        note = "  not in rtl/pst_full.f"
    elif not all_lines:
        note = "  no coverage data"
        missing.append(path)
    print(f"{path:28} {hit_lines:6}/{all_lines:<7} {percent(hit_lines, all_lines):6.1f} "
          f"{hit_branch:6}/{all_branch:<7} {percent(hit_branch, all_branch):6.1f} "
          f"{waived[path]:6}{note}")
line_pct = percent(*total_lines)
branch_pct = percent(*total_branch)
print(f"{'total':28} {total_lines[0]:6}/{total_lines[1]:<7} {line_pct:6.1f} "
      f"{total_branch[0]:6}/{total_branch[1]:<7} {branch_pct:6.1f} {sum(waived.values()):6}")
for path, _, reason, number in waivers:
    if not waiver_used[number]:
        print(f"note: waiver line {number} ({path}) matches no point")
for path in missing:
    print(f"FAIL {path} has no coverage data")
    ok = False
if line_pct < TARGET:
    print(f"FAIL line coverage {line_pct:.1f}% is under {TARGET:.0f}%")
    ok = False
if branch_pct < TARGET:
    print(f"FAIL branch coverage {branch_pct:.1f}% is under {TARGET:.0f}%")
    ok = False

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
