#!/usr/bin/env bash
# Reports setup timing of a synthesized netlist at the slow corner.
# Usage: syn/sta.sh NETLIST [BUILD]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$1
build=${2:-full}
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PST_BUILD="$build" \
  print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES = //p')
[ -n "$libs" ] || { echo "sta: no liberty files"; exit 1; }

script=$(mktemp /tmp/pst_sta.XXXXXX.tcl)
{
  for lib in $libs; do echo "read_liberty $lib"; done
  echo "read_verilog $netlist"
  echo "link_design pst_top"
  echo "read_sdc $root/syn/constraint.sdc"
  echo "report_checks -path_delay max -group_path_count 5 -format full_clock_expanded -digits 1"
  echo "puts \"worst_slack [sta::worst_slack_cmd max]\""
  echo "report_tns"
  echo "exit"
} >"$script"
sta -no_splash -exit "$script"
rm -f "$script"
