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
# Check that every task of a file reported a pass
all_passed() {
  local task
  for task in $2; do
    grep -qF "/$1_$task] DONE (PASS" "build/formal/$1.log" || return 1
  done
}

for sby_file in "${proofs[@]}"; do
  name=$(basename "$sby_file" .sby)
  dir=$(dirname "$sby_file")
  echo "== sby $sby_file"
  tasks=$(awk '/^\[tasks\]/ { on = 1; next } /^\[/ { on = 0 } on && NF { print $1 }' "$sby_file" | tr '\n' ' ')
  # Run the tasks one by one, each in its own SymbiYosys process: one process for all tasks can
  # stall for good when it has fewer job slots than tasks, as a task that ends its proof with an
  # engine still running does not give that engine's slot back, and processes side by side share
  # the status database of the prefix. Limit each file by processor time, as CI runs it beside
  # other targets on a loaded machine.
  if [ -n "$tasks" ] && (cd "$dir" && python3 "$root/scripts/proc_limit.py" --cpu "$cpu_limit" --wall "$wall_limit" -- \
      bash -c 'rc=0; for task in $2; do sby -f --prefix "$1" "$0" "$task" || rc=1; done; exit $rc' \
      "$(basename "$sby_file")" "../../build/formal/$name" "$tasks") >"build/formal/$name.log" 2>&1 \
      && ! grep -qE "DONE \((FAIL|ERROR|UNKNOWN|TIMEOUT)" "build/formal/$name.log" \
      && all_passed "$name" "$tasks"; then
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
