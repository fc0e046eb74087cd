#!/usr/bin/env bash
# Synthesizes the full-size design with the OpenROAD flow and reports timing at the slow corner.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
work=$root/build/synth
mkdir -p "$work"
cd "$work"

echo "== synthesis of the full-size build"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PST_BUILD=full \
  WORK_HOME="$work" synth 2>&1 | tee synth.log | grep -E "^\[|Error|ERROR" || true

netlist=$(ls "$work"/results/asap7/pst_full/base/1_synth.v 2>/dev/null || ls "$work"/results/asap7/pst_full/base/1_2_yosys.v)
[ -f "$netlist" ] || { echo "synth: no netlist"; exit 1; }

echo "== timing at the slow corner"
"$root/syn/sta.sh" "$netlist" | tee sta.log
grep -q "^worst_slack" sta.log || { echo "synth: timing report incomplete"; exit 1; }
