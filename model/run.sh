#!/usr/bin/env bash
# Model checks of the shootdown protocol and the slice pipeline
set -u
cd "$(dirname "$0")/.."
build="${MODEL_BUILD:-build/model}"
limit="${MODEL_TIME_LIMIT:-300}"
threads="${MODEL_THREADS:-2}"
only="${1:-}"
mkdir -p "$build"

if ! command -v rumur >/dev/null 2>&1; then
  echo "FAIL rumur not found on PATH (apt package rumur)"
  exit 1
fi

failed=0
ran=0
cpu_total=0

# Run one configuration: name, model file, expected result (pass, or the
# message of the error it must find), then NAME=VALUE constant overrides.
check() {
  local name="$1" model="$2" expect="$3"
  shift 3
  if [ -n "$only" ] && [[ "$name" != *"$only"* ]]; then
    return
  fi
  ran=$((ran + 1))
  local source="$build/$name.m"
  cp "model/$model" "$source"
  local setting
  for setting in "$@"; do
    local key="${setting%%=*}" value="${setting#*=}"
    if ! grep -q "^  $key: " "$source"; then
      echo "FAIL $name: no constant $key in $model"
      failed=$((failed + 1))
      return
    fi
    sed -i "s/^  $key: .*;/  $key: $value;/" "$source"
  done

  echo "== $name ($model${*:+, $*})"
  if ! rumur --deadlock-detection stuck --threads "$threads" --colour off \
      --output "$build/$name.c" "$source" >"$build/$name.gen.log" 2>&1; then
    echo "FAIL $name: rumur could not generate the verifier"
    tail -5 "$build/$name.gen.log"
    failed=$((failed + 1))
    return
  fi
  if ! cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread >"$build/$name.cc.log" 2>&1; then
    echo "FAIL $name: verifier does not compile"
    tail -5 "$build/$name.cc.log"
    failed=$((failed + 1))
    return
  fi

  # Time the verifier in wall and processor seconds
  local start=$SECONDS rc cpu TIMEFORMAT="%U %S"
  { time timeout "$limit" "$build/$name" >"$build/$name.log" 2>&1; } 2>"$build/$name.cpu"
  rc=$?
  local took=$((SECONDS - start))
  cpu=$(awk '{printf "%.0f", $1 + $2}' "$build/$name.cpu")
  cpu_total=$((cpu_total + cpu))
  local states
  states=$(grep -Eo '^[[:space:]]*[0-9]+ states,' "$build/$name.log" | tail -1 | awk '{print $1}')

  if [ $rc -eq 124 ]; then
    echo "FAIL $name: no result within ${limit} s"
    failed=$((failed + 1))
  elif [ "$expect" = pass ]; then
    if [ $rc -eq 0 ] && grep -q "No error found" "$build/$name.log"; then
      echo "PASS $name: no error, ${states:-?} states in ${took} s (${cpu} processor-s)"
    else
      local message
      message=$(grep -m1 -A2 'error trace for the error' "$build/$name.log" | tail -1)
      [ -n "${message// /}" ] || message=$(grep -m1 -E 'failed|deadlock|error' "$build/$name.log")
      echo "FAIL $name: $(echo "$message" | sed 's/^[[:space:]]*//')"
      failed=$((failed + 1))
    fi
  else
    if [ $rc -ne 0 ] && grep -qF "$expect" "$build/$name.log"; then
      echo "PASS $name: counterexample found as expected ($expect), ${states:-?} states in ${took} s (${cpu} processor-s)"
    else
      echo "FAIL $name: expected the error \"$expect\" (exit $rc)"
      failed=$((failed + 1))
    fi
  fi
}

# Shootdown messages, protocol as planned
check shootdown shootdown.m pass
check shootdown_wide_stale shootdown.m pass WIDE_STALE=1
check shootdown_wrap shootdown.m pass EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2 \
  CHECK_PROGRESS=0

# Shootdown messages, flawed variants that must be caught
check flaw_walker_epoch shootdown.m \
  "L2 holds a translation older than a completed invalidation" WALKER_EPOCH_AT_FIRST=1
check flaw_hit_epoch shootdown.m \
  "older than a completed invalidation" HIT_EPOCH_CURRENT=1
check flaw_no_gate shootdown.m \
  "older than a completed invalidation" EPOCH_MOD=4 NUM_WALKERS=1 MAX_EDITS=1 MAX_BARE_INVS=2 \
  NO_OLD_FILL_GATE=1 CHECK_PROGRESS=0

# Slice pipeline as planned, progress with lookups of one context
check slice slice_pipe.m pass CHECK_PROGRESS=0
check slice_progress slice_pipe.m pass LOOKUP_CTX=1
check slice_tables slice_pipe.m pass NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
check slice_sweep_bound slice_pipe.m pass NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12 CHECK_PROGRESS=0
check slice_sweep_tight slice_pipe.m "sweep runs past its bound" \
  NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=11 CHECK_PROGRESS=0
check slice_sweep_in_flight slice_pipe.m pass SWEEP_COUNTS_IN_FLIGHT=1 CHECK_PROGRESS=0

# Slice pipeline with the arbitration of the RTL
check slice_rtl slice_pipe.m pass ARB_RTL=1 CHECK_PROGRESS=0
check slice_rtl_progress slice_pipe.m pass ARB_RTL=1 LOOKUP_CTX=1
check slice_rtl_tables slice_pipe.m pass ARB_RTL=1 NUM_SETS=1 NUM_FILTERS=2 NUM_MSHRS=2
check slice_rtl_sweep_bound slice_pipe.m pass ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=11 CHECK_PROGRESS=0
check slice_rtl_sweep_tight slice_pipe.m "sweep runs past its bound" \
  ARB_RTL=1 RESERVE_PERIOD=8 SWEEP_BOUND=10 CHECK_PROGRESS=0

# Slice pipeline with the park queue, no invalidations
check slice_park slice_pipe.m pass PARK_CHECK=1 NUM_SETS=1 NUM_CTX=3 NUM_MSHRS=1 NUM_PARK=2 \
  WALK_MAX=3 PARK_BOUND=11 CHECK_PROGRESS=0
check slice_park_tight slice_pipe.m "parked miss waits past its bound" \
  PARK_CHECK=1 NUM_SETS=1 NUM_CTX=3 NUM_MSHRS=1 NUM_PARK=2 WALK_MAX=3 PARK_BOUND=10 CHECK_PROGRESS=0
check flaw_park_no_reserve slice_pipe.m "parked miss waits past its bound" \
  PARK_CHECK=1 NUM_SETS=1 NUM_CTX=3 NUM_MSHRS=1 NUM_PARK=2 WALK_MAX=3 PARK_BOUND=40 NO_RESERVE=1 \
  CHECK_PROGRESS=0

# Slice pipeline with the MSHRs, fill window and park queue of the RTL
window="WINDOW=1 ARB_RTL=1 NUM_SETS=1 NUM_WAYS=2 LOOKUP_CTX=1 NUM_MSHRS=2"
check slice_window slice_pipe.m pass $window NUM_ACC=2 NUM_PARK=1
check slice_window_park slice_pipe.m pass $window NUM_PARK=2
check slice_window_pages slice_pipe.m pass $window LOOKUP_CTX=2 NUM_PARK=1
check slice_window_faults slice_pipe.m pass $window NUM_ACC=2 NUM_PARK=1 FAULTS=1 CHECK_PROGRESS=0
check slice_window_faults_progress slice_pipe.m pass $window NUM_PARK=1 FAULTS=1
check slice_window_short slice_pipe.m "two valid ways hold one page" \
  $window NUM_ACC=2 NUM_PARK=1 WINDOW_AFTER_WRITE=1 CHECK_PROGRESS=0

# Fill window, flawed variants that must be caught
check flaw_join_old_epoch slice_pipe.m "joined miss gets a translation that its L1 drops" \
  $window NUM_ACC=2 NUM_PARK=1 JOIN_OLD_EPOCH=1 CHECK_PROGRESS=0
check flaw_join_in_broadcast slice_pipe.m "joined miss gets a translation that its L1 drops" \
  $window NUM_ACC=2 NUM_PARK=1 JOIN_IN_BROADCAST=1 CHECK_PROGRESS=0
check flaw_window_no_park slice_pipe.m "miss walks although a held translation answers it" \
  $window NUM_ACC=2 NUM_PARK=1 NO_WINDOW_PARK=1 CHECK_PROGRESS=0
check flaw_second_writer slice_pipe.m "two valid ways hold one page" \
  $window NUM_ACC=2 NUM_PARK=1 SECOND_WRITER=1 CHECK_PROGRESS=0

# Slice pipeline, flawed variants that must be caught
check flaw_valid_s1 slice_pipe.m \
  "hit returned with an epoch whose descriptor covered it" VALID_READ_S1=1 CHECK_PROGRESS=0
check flaw_bulk_no_slot slice_pipe.m \
  "hit returned with an epoch whose descriptor covered it" BULK_NO_SLOT=1 CHECK_PROGRESS=0
check flaw_fill_check_early slice_pipe.m \
  "hit returned with an epoch whose descriptor covered it" FILL_CHECK_AT_ARRIVAL=1 CHECK_PROGRESS=0
check flaw_slot_lost slice_pipe.m \
  "sweep runs past its bound" NUM_SETS=1 RESERVE_PERIOD=8 SWEEP_BOUND=12 RESERVED_SLOT_LOST=1 \
  CHECK_PROGRESS=0

if [ $ran -eq 0 ]; then
  echo "FAIL no configuration matches $only"
  exit 1
fi
echo "verifiers took $cpu_total processor-s on $threads threads"
echo "models: $((ran - failed)) passed, $failed failed"
[ $failed -eq 0 ]
