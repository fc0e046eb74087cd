#!/usr/bin/env bash
# Runs every SymbiYosys proof under formal/ and fails unless each one passes.
set -uo pipefail
cd "$(dirname "$0")/.."
root=$PWD
mkdir -p build/formal

# Processor seconds per proof file, about six times the largest file on a quiet machine, and a
# wall-clock backstop
cpu_limit=${PST_FORMAL_CPU:-3000}
wall_limit=${PST_FORMAL_WALL:-5400}
pass=0
fail=0
shopt -s nullglob
proofs=(formal/*/*.sby)
if [ ${#proofs[@]} -eq 0 ]; then
  echo "formal: no proofs found"
  exit 1
fi
for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  dir=$(dirname "$sby_file")
  echo "== sby $sby_file"
  # Limit each file by processor time, as CI runs it beside other targets on a loaded machine
  if (cd "$dir" && python3 "$root/scripts/proc_limit.py" --cpu "$cpu_limit" --wall "$wall_limit" -- \
      sby -f --prefix "../../build/formal/$name" "$(basename "$sby_file")") >"build/formal/$name.log" 2>&1 \
      && ! grep -qE "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "build/formal/$name.log"; then
    echo "PASS $name"
    pass=$((pass + 1))
  else
    echo "FAIL $name (log build/formal/$name.log)"
    # Name each task that failed or never finished, and its failed property
    awk '/^SBY +[0-9:]+ \[/ { match($0, /\[[^]]*\]/); task = substr($0, RSTART + 1, RLENGTH - 2)
           sub(/.*\//, "", task); seen[task] = 1 }
         /DONE \(/ { done[task] = 1; if ($0 !~ /DONE \(PASS/) print "  " task ": " substr($0, index($0, "DONE")) }
         /failed assertion|unreached cover|Assert failed/ { print "  " task ": " substr($0, index($0, "]") + 2) }
         END { for (t in seen) if (!(t in done)) print "  " t ": did not finish" }' "build/formal/$name.log"
    # Name the properties of every task that did not pass, since an undecided one reports none
    for work in build/formal/"$name"_*/; do
      task=$(basename "$work")
      [ -e "$work/PASS" ] || ! grep -qF "/$task]" "build/formal/$name.log" && continue
      props=$(python3 -c 'import json, sys
design = json.load(open(sys.argv[1]))
names = {"$assert": [], "$cover": []}
for module in design["modules"]:
    for sort in module.get("cell_sorts", []):
        names.get(sort["type"], []).extend(cell["name"] for cell in sort["cells"])
print("; ".join(word + " " + " ".join(names[kind]) for kind, word in (("$assert", "asserts"), ("$cover", "covers"))
                if names[kind]))' "$work/model/design.json" 2>/dev/null)
      echo "  $task: ${props:-no model was built, so its properties are not known}"
    done
    grep "^proc_limit: stopped" "build/formal/$name.log"
    tail -5 "build/formal/$name.log"
    fail=$((fail + 1))
  fi
done
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
