#!/usr/bin/env bash
# Builds and runs every test listed in the tests.txt files under dv/.
# Usage: scripts/run_tests.sh [filter]
set -u
cd "$(dirname "$0")/.."
filter="${1:-}"
build=build/test
jobs=$(nproc)
mkdir -p "$build"
pass=0
fail=0
known=0
failed_names=""
declare -A built

is_known() {
  grep -qx "$1" dv/known_failures.txt 2>/dev/null
}

while read -r name tbdir top params plusargs; do
  case "$name" in ''|'#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != *"$filter"* ]] && continue
  key="$tbdir:$top:$params"
  obj="$build/${tbdir//\//_}_${top}_${params//[^A-Za-z0-9]/_}"
  if [ -z "${built[$key]:-}" ]; then
    echo "== build $tbdir ($params)"
    gparams=""
    [ "$params" != "-" ] && gparams=$(echo "$params" | tr ',' '\n' | sed 's/^/-G/' | tr '\n' ' ')
    if verilator --binary --timing --assert -j "$jobs" -O1 -Wno-fatal -Wno-lint -Wno-style \
        --x-assign unique --x-initial unique \
        -CFLAGS -O1 --top-module "$top" $gparams \
        -f "$tbdir/tb.f" -Mdir "$obj" -o sim >"$obj.build.log" 2>&1; then
      built[$key]=ok
    else
      built[$key]=fail
      tail -30 "$obj.build.log"
    fi
  fi
  log="$build/$name.log"
  if [ "${built[$key]}" = ok ]; then
    pa=""
    [ "$plusargs" != "-" ] && pa=$(echo "$plusargs" | tr ',' ' ')
    timeout 900 "$obj/sim" +verilator+rand+reset+2 +verilator+seed+1 $pa >"$log" 2>&1
    rc=$?
  else
    echo "build failed" >"$log"
    rc=1
  fi
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    echo "PASS $name"
    grep -h "^PERF" "$log" || true
    pass=$((pass + 1))
  elif is_known "$name"; then
    echo "KNOWN-FAIL $name (listed in the known issues)"
    known=$((known + 1))
  else
    echo "FAIL $name (log $log)"
    tail -15 "$log"
    fail=$((fail + 1))
    failed_names="$failed_names $name"
  fi
done < <(cat dv/unit/*/tests.txt dv/top/tests.txt 2>/dev/null)

echo "known failures: $known"
[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
