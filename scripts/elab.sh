#!/usr/bin/env bash
# Elaborates the design in Yosys and fails on latches, loops, undriven or multiply driven nets.
set -euo pipefail
cd "$(dirname "$0")/.."
mkdir -p build/elab
files=$(grep -v '^+incdir' rtl/pst_full.f | tr '\n' ' ')
status=0

for build in full layout; do
  params=""
  [ "$build" = layout ] && params="-G NUM_CORES=2 -G NUM_SLICES=2"
  log=build/elab/$build.log
  echo "== yosys elaboration ($build)"
  if ! yosys -q -l "$log" -p "
      read_slang -I rtl/include $params --top pst_top $files
      hierarchy -check -top pst_top
      proc
      opt_clean
      select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr
      check -assert
    " >/dev/null; then
    echo "elab ($build): FAILED, see $log"
    grep -iE "warning|error|latch|loop|driver|undriven" "$log" | head -40 || true
    status=1
  else
    echo "elab ($build): clean"
  fi
done
exit $status
