#!/usr/bin/env bash
# Runs the OpenROAD flow on the two-core, two-slice layout build to a routed design.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
work=$root/build/pnr
mkdir -p "$work"
cd "$work"
echo "== layout of the 2-core, 2-slice build"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PST_BUILD=layout \
  WORK_HOME="$work" NUM_CORES="$(nproc)" 2>&1 | tee pnr.log | grep -E "^\[|Error|ERROR" || true
report=$(ls "$work"/reports/asap7/pst_layout/base/6_finish.rpt 2>/dev/null || true)
[ -n "$report" ] || { echo "pnr: flow did not finish"; exit 1; }
grep -E "slack|violation|DRC" "$report" | head -20
