#!/usr/bin/env bash
# CI targets, run side by side
# The tests are built once with coverage, and the coverage target reports that run, so no test is
# built or run twice. PST_JOBS sets the job count (default nproc).
set -u
cd "$(dirname "$0")/.."
jobs=${PST_JOBS:-$(nproc)}
logs=build/ci/logs
test_dir=build/test
rm -rf "$logs"
mkdir -p "$logs"
export PST_JOBS=$jobs
begin=$(date +%s)

# Run one target into its log and record its exit code, wall time and processor time
run_target() {
  local name=$1 start rc TIMEFORMAT="%U %S"
  shift
  start=$(date +%s)
  echo "start $name at $(date -u +%H:%M:%S)"
  { time "$@" >"$logs/$name.log" 2>&1; } 2>"$logs/$name.cpu"
  rc=$?
  echo "$rc $(($(date +%s) - start)) $(awk '{printf "%.1f", ($1 + $2) / 60}' "$logs/$name.cpu")" \
    >"$logs/$name.time"
  echo "done $name: $([ $rc -eq 0 ] && echo pass || echo FAIL) in $(($(date +%s) - start)) s"
}

# Start the tests first, as the top-level builds are the longest path
echo "== CI with $jobs jobs"
# The full-size top-level build counts cover points only, because line and expression
# points for eight cores take several times longer to compile, and the two-core top-level
# build and the unit testbenches instrument the same RTL.
run_target test env PST_COVERAGE=1 PST_COVERAGE_POINTS_ONLY='^dv/top tb_top -$' \
  PST_TEST_DIR="$test_dir" make -s test &
test_pid=$!
run_target lint make -s lint &
run_target elab make -s elab &
run_target formal make -s formal &

# Mutants yield the processor to the tests
run_target mutants nice -n 10 make -s mutants &

# Report coverage of the test run once it ends
wait "$test_pid"
run_target coverage env COV_TEST_DIR="$test_dir" make -s coverage
wait

# Print each log and the time table
pass=0
fail=0
for name in lint test elab formal mutants coverage; do
  echo
  echo "==== make $name"
  cat "$logs/$name.log"
done
echo
echo "==== wall time per target ($jobs jobs, targets side by side)"
printf '%-10s %-6s %8s %12s\n' target result seconds "cpu minutes"
cpu_total=0
for name in lint test elab formal mutants coverage; do
  read -r rc seconds cpu <"$logs/$name.time" 2>/dev/null || { rc=1 seconds=- cpu=0; }
  cpu_total=$(awk -v a="$cpu_total" -v b="$cpu" 'BEGIN {print a + b}')
  if [ "$rc" = 0 ]; then
    result=pass
    pass=$((pass + 1))
  else
    result=FAIL
    fail=$((fail + 1))
  fi
  printf '%-10s %-6s %8s %12s\n' "$name" "$result" "$seconds" "$cpu"
done
printf '%-10s %-6s %8s %12s\n' total "" "$(($(date +%s) - begin))" "$cpu_total"
echo "targets: $pass passed, $fail failed"
[ $fail -eq 0 ]
