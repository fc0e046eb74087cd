#!/usr/bin/env bash
# Seed sweep of top-level tests
# Usage: scripts/seed_sweep.sh COUNT FIRST_SEED [test ...]. PST_TEST_DIR names the build folder
# (make test builds there), PST_JOBS the runs at once, PST_SWEEP_CYCLES replaces +cycles.
set -u
cd "$(dirname "$0")/.."
count=${1:?count of seeds}
first=${2:?first seed}
shift 2
names=("$@")
[ ${#names[@]} -eq 0 ] && names=(top2_random top2_random_b top2_random_c top2_random_d
  top_random top_random_b top_random_c top_random_d top_sdn_mid_walk top_race_global
  top2_race_global top_s2_ipa_table top_s2_ipa_block top_inv_storm top_sdn_ctx_switch
  top2_l2_fill_window)
build=${PST_TEST_DIR:-build/test}
jobs=${PST_JOBS:-2}
out="$build/sweep"
mkdir -p "$out"
runs="$out/runs.lst"
: >"$runs"

# List the runs, building each testbench once through the test runner
for name in "${names[@]}"; do
  line=$(cat dv/top/tests*.txt | awk -v n="$name" '$1 == n')
  if [ -z "$line" ]; then
    echo "FAIL sweep: no test $name in dv/top/tests*.txt"
    exit 1
  fi
  read -r _ tbdir top params plusargs <<<"$line"
  obj="$build/${tbdir//\//_}_${top}_${params//[^A-Za-z0-9]/_}"
  if [ ! -x "$obj/sim" ]; then
    echo "== build for $name"
    scripts/run_tests.sh "$name" >"$out/build_$name.log" 2>&1
    if [ ! -x "$obj/sim" ]; then
      echo "FAIL sweep: no simulator for $name, see $out/build_$name.log"
      exit 1
    fi
  fi
  for seed in $(seq "$first" $((first + count - 1))); do
    pa=$(echo "$plusargs" | tr ',' ' ' | sed "s/+seed=[0-9]*/+seed=$seed/")
    [ -n "${PST_SWEEP_CYCLES:-}" ] && pa=$(echo "$pa" | sed "s/+cycles=[0-9]*/+cycles=$PST_SWEEP_CYCLES/")
    echo "$name $seed $obj/sim +verilator+rand+reset+2 +verilator+seed+$seed $pa" >>"$runs"
  done
done

# Run one seed and record its outcome
run_seed() {
  local name=$1 seed=$2
  shift 2
  local log="$out/${name}_$seed.log" rc
  timeout 1800 "$@" >"$log" 2>&1
  rc=$?
  if [ $rc -eq 0 ] && grep -q "TEST PASSED" "$log" && ! grep -q -e "TEST FAILED" -e "%Error" "$log"; then
    echo "pass" >"$log.result"
  elif [ $rc -eq 124 ]; then
    echo "timeout" >"$log.result"
  else
    echo "fail" >"$log.result"
  fi
  echo "done $name seed $seed ($(cat "$log.result"))"
}
export -f run_seed
export out

echo "== $(wc -l <"$runs") runs, $jobs at once"
xargs -P "$jobs" -L 1 bash -c 'run_seed "$@"' _ <"$runs"

# Report every run
fail=0
while read -r name seed cmd; do
  log="$out/${name}_$seed.log"
  result=$(cat "$log.result" 2>/dev/null || echo "not run")
  if [ "$result" = pass ]; then
    echo "PASS $name seed $seed"
  else
    echo "FAIL $name seed $seed ($result, log $log): $cmd"
    fail=$((fail + 1))
  fi
done <"$runs"
echo "$(($(wc -l <"$runs") - fail)) passed, $fail failed"
[ $fail -eq 0 ]
