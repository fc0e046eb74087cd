#!/usr/bin/env bash
# Builds and runs every test listed in the tests.txt files under dv/.
# Usage: scripts/run_tests.sh [filter]; PST_TEST_DIR sets the work folder, PST_JOBS the job count,
# PST_COVERAGE=1 builds with line, branch and expression coverage of the RTL and cover points,
# PST_COVERAGE_TOGGLE=1 adds toggle coverage, and PST_COVERAGE_POINTS_ONLY names builds
# ("tbdir top params", an extended regular expression) that count cover points only
set -u
cd "$(dirname "$0")/.."
filter="${1:-}"
build=${PST_TEST_DIR:-build/test}
mkdir -p "$build"
jobs=${PST_JOBS:-$(nproc)}
coverage=${PST_COVERAGE:-0}
cover_file=dv/sva/pst_cover_sva.sv

# Check the tools
for tool in verilator make timeout; do
  if ! command -v "$tool" >/dev/null; then
    echo "FAIL test: $tool not found"
    exit 1
  fi
done

# Compile through ccache when it is installed, so the Verilator runtime is compiled once
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=${CCACHE_DIR:-$PWD/build/ccache}
  export CCACHE_MAXSIZE=${CCACHE_MAXSIZE:-20G}
fi

# Collect the selected tests
list="$build/tests.lst"
: >"$list"
while read -r name tbdir top params plusargs; do
  case "$name" in '' | '#'*) continue ;; esac
  [ -n "$filter" ] && [[ "$name" != *"$filter"* ]] && continue
  echo "$name $tbdir $top $params $plusargs" >>"$list"
done < <(cat dv/unit/*/tests.txt dv/top/tests*.txt 2>/dev/null)
if [ ! -s "$list" ]; then
  echo "FAIL test: no tests selected"
  exit 1
fi

objdir() {
  local tbdir=$1 top=$2 params=$3
  echo "$build/${tbdir//\//_}_${top}_${params//[^A-Za-z0-9]/_}"
}

# Take a build slot: the first always, a further one while 6 GB of memory are free
take_slot() {
  local slot available
  while :; do
    available=$(awk '/^MemAvailable:/ {print int($2 / 1048576)}' /proc/meminfo)
    for slot in $(seq 1 "$build_slots"); do
      [ "$slot" -gt 1 ] && [ "$available" -lt 6 ] && break
      mkdir "$build/.slot$slot" 2>/dev/null && { echo "$slot"; return; }
    done
    sleep 3
  done
}

# Build one testbench configuration
build_one() {
  local tbdir=$1 top=$2 params=$3
  local obj gparams="" extra=() start slot try rc cpu TIMEFORMAT="%U %S"
  obj=$(objdir "$tbdir" "$top" "$params")
  # Give each parameter as a define too (NUM_CORES=2 as PST_TB_NUM_CORES_2), so that a
  # testbench can bind a checker in one build only
  [ "$params" != "-" ] && gparams=$(echo "$params" | tr ',' '\n' |
    sed 's/^\(.*\)=\(.*\)$/-G\1=\2 +define+PST_TB_\1_\2/' | tr '\n' ' ')
  if [ "$coverage" = 1 ]; then
    extra=(--coverage-line --coverage-user --coverage-expr dv/coverage.vlt)
    [ "${PST_COVERAGE_TOGGLE:-0}" = 1 ] && extra+=(--coverage-toggle)
    [ -n "${PST_COVERAGE_POINTS_ONLY:-}" ] && echo "$tbdir $top $params" |
      grep -qE "$PST_COVERAGE_POINTS_ONLY" && extra=(--coverage-user dv/coverage.vlt)
    grep -qE 'pst_full\.f|pst_top\.v' "$tbdir/tb.f" && extra+=("$cover_file")
  fi
  slot=$(take_slot)
  echo "== build $tbdir $top ($params)"
  start=$(date +%s)
  for try in 1 2; do
    [ "$try" = 2 ] && rm -rf "$obj"
    # Optimize the per-cycle code only: the run-once code of a coverage build (its point
    # tables) takes gcc twenty times longer at -O1 than at the default -O0
    { time verilator --binary --timing --assert -j 3 -O1 -Wno-fatal -Wno-lint -Wno-style \
      --x-assign unique --x-initial unique "${extra[@]}" \
      -MAKEFLAGS OPT_FAST=-O1 --top-module "$top" $gparams \
      -f "$tbdir/tb.f" -Mdir "$obj" -o sim >"$obj.build.log" 2>&1; } 2>"$obj.cpu"
    rc=$?
    [ $rc -eq 0 ] && break
    # Retry once after the compiler was killed for memory
    grep -q "Killed signal" "$obj.build.log" || break
    echo "   rebuild $tbdir $top ($params) after the compiler was killed"
  done
  rmdir "$build/.slot$slot"
  if [ $rc -eq 0 ]; then
    echo ok >"$obj.built"
    cpu=$(awk '{printf "%.0f", $1 + $2}' "$obj.cpu")
    echo "   built $tbdir $top ($params) in $(($(date +%s) - start)) s, $cpu processor-s"
  else
    echo fail >"$obj.built"
    echo "build failed: $tbdir $top ($params), log $obj.build.log"
  fi
}

# Run one test and record its outcome
run_one() {
  local name=$1 tbdir=$2 top=$3 params=$4 plusargs=$5
  local obj log pa="" rc cov=() start TIMEFORMAT="%U %S"
  obj=$(objdir "$tbdir" "$top" "$params")
  log="$build/$name.log"
  rm -f "$build/cov/$name.dat"
  [ "$coverage" = 1 ] && cov=(+verilator+coverage+file+"$build/cov/$name.dat")
  start=$(date +%s)
  if [ "$(cat "$obj.built" 2>/dev/null)" = ok ]; then
    [ "$plusargs" != "-" ] && pa=$(echo "$plusargs" | tr ',' ' ')
    { time timeout 1800 "$obj/sim" +verilator+rand+reset+2 +verilator+seed+1 $pa "${cov[@]}" \
      >"$log" 2>&1; } 2>"$log.cpu"
    rc=$?
  else
    echo "build failed" >"$log"
    rc=1
  fi
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    echo pass >"$log.result"
  elif [ $rc -eq 124 ]; then
    echo timeout >"$log.result"
  else
    echo fail >"$log.result"
  fi
  echo "done $name ($(cat "$log.result"), $(($(date +%s) - start)) s," \
    "$(awk '{printf "%.1f", $1 + $2}' "$log.cpu" 2>/dev/null || echo 0) processor-s)"
}
# Let every job build, so no job waits idle for a slot
build_slots=$jobs
export -f objdir build_one run_one take_slot
export build coverage cover_file build_slots

# Write a makefile so each test starts as soon as its testbench is built
rm -f "$build"/*.built "$build"/*.log.result
rm -rf "$build"/.slot*
mkdir -p "$build/cov"
rules="$build/tests.mk"
{
  echo "SHELL := /bin/bash"
  echo "all:"
  awk '{print $2, $3, $4}' "$list" | awk '!seen[$0]++' | while read -r tbdir top params; do
    obj=$(objdir "$tbdir" "$top" "$params")
    printf '%s.built:\n\t@build_one %q %q %q\n' "$obj" "$tbdir" "$top" "$params"
  done
  # List the top-level tests first, so their long builds start first
  { grep ' dv/top ' "$list"; grep -v ' dv/top ' "$list"; } | while read -r name tbdir top params plusargs; do
    obj=$(objdir "$tbdir" "$top" "$params")
    printf 'all: %s\n%s: %s.built\n\t@run_one %q %q %q %q %q\n.PHONY: %s\n' \
      "$name" "$name" "$obj" "$name" "$tbdir" "$top" "$params" "$plusargs" "$name"
  done
} >"$rules"
echo "== $(wc -l <"$list") tests, $jobs jobs, $build_slots builds at once, coverage $([ "$coverage" = 1 ] && echo on || echo off)"
make -s -r -f "$rules" -j "$jobs" all

# Report in list order
pass=0
fail=0
known=0
failed_names=""
while read -r name tbdir top params plusargs; do
  log="$build/$name.log"
  result=$(cat "$log.result" 2>/dev/null)
  if [ "$result" = pass ]; then
    echo "PASS $name"
    grep -h "^PERF" "$log" || true
    pass=$((pass + 1))
  elif grep -qx "$name" dv/known_failures.txt 2>/dev/null; then
    echo "KNOWN-FAIL $name (${result:-not run}, listed in the known issues)"
    known=$((known + 1))
  else
    echo "FAIL $name (${result:-not run}, log $log)"
    tail -15 "$log"
    fail=$((fail + 1))
    failed_names="$failed_names $name"
  fi
done <"$list"

echo "known failures: $known"
[ -n "$failed_names" ] && echo "failed:$failed_names"
echo "$pass passed, $fail failed"
[ $fail -eq 0 ]
