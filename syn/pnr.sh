#!/usr/bin/env bash
# Unit-by-unit layout at reduced sizes
# Usage: syn/pnr.sh [unit ...]
#   PST_PNR_WORK=dir sets the work folder (default build/pnr),
#   PST_PNR_CHECK_ONLY=1 checks layouts already finished there without running the flow, and
#   PST_PNR_ROUTE_THREADS=n sets the threads of the steps after global routing (default 4 for
#   most units, 2 for l1tlb and l2slice, whose detailed routes otherwise need most of the memory).
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
units=${*:-adupd axi csr sdn xbar ras itlb l1tlb pwc walk l2slice}
work=${PST_PNR_WORK:-$root/build/pnr}
check_only=${PST_PNR_CHECK_ONLY:-0}
[ -n "${FLOW_HOME:-}" ] && command -v openroad >/dev/null || { echo "pnr: FLOW_HOME or openroad missing"; exit 1; }

# Copy the sources, so that edits made during a run of several hours do not reach it
src=$work/src
if [ "$check_only" != 1 ]; then
  rm -rf "$src"
  mkdir -p "$src"
  cp -r rtl syn "$src/"
fi
[ -f "$src/syn/config.mk" ] || { echo "pnr: no source copy in $src"; exit 1; }

failed=0
for unit in $units; do
  unit_work=$work/$unit
  flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$src/syn/config.mk" PST_BUILD="$unit"
    PST_SIZE=reduced WORK_HOME="$unit_work" NUM_CORES=4)
  case "$unit" in l1tlb | l2slice) route_threads=${PST_PNR_ROUTE_THREADS:-2} ;; *) route_threads=${PST_PNR_ROUTE_THREADS:-4} ;; esac
  mkdir -p "$unit_work"

  # Run the flow to the final report
  if [ "$check_only" != 1 ]; then
    echo "== layout of $unit, reduced size ($(date +%H:%M)), log in $unit_work/flow.log"
    start=$SECONDS
    : >"$unit_work/flow.log"

    # Wait for memory before detailed routing, which takes about 1.5 GB and 0.3 GB for every
    # thousand cells, so that two layouts at once do not run the machine out of it
    if TMPDIR=/tmp "${flow[@]}" grt >>"$unit_work/flow.log" 2>&1; then
      cells=$(python3 -c "import json, sys; print(json.load(open(sys.argv[1]))['globalroute__design__instance__count'])" \
        "$unit_work"/logs/asap7/*/base/5_1_grt.json 2>/dev/null || echo 0)
      need_kb=$(((cells * 3 / 10 + 1500) * 1024))

      # Wait at most for nine tenths of the machine, so that a unit larger than the
      # machine routes once the machine is nearly free instead of waiting forever
      total_kb=$(awk '/^MemTotal:/ { print $2 }' /proc/meminfo)
      [ "$need_kb" -le $((total_kb * 9 / 10)) ] || need_kb=$((total_kb * 9 / 10))
      while [ "$(awk '/^MemAvailable:/ { print $2 }' /proc/meminfo)" -lt "$need_kb" ]; do
        [ -n "${waited:-}" ] || echo "  waiting for $((need_kb / 1048576)) GB of free memory to route $cells cells"
        waited=1
        sleep 60
      done
      unset waited
    fi
    if ! TMPDIR=/tmp "${flow[@]}" NUM_CORES="$route_threads" >>"$unit_work/flow.log" 2>&1; then
      grep -E "ERROR|Error" "$unit_work/flow.log" | head -10
      echo "pnr: $unit flow failed"
      failed=1
      continue
    fi
    echo "  flow took $(( (SECONDS - start) / 60 )) min"
  fi
  echo "== checks of $unit ($(date +%H:%M))"

  # Time both corners on the routed database with its extracted parasitics
  if ! echo 'foreach corner {WC BC} {
      set scene [sta::find_scene $corner]
      puts "sta $corner setup [sta::format_time [sta::worst_slack_scene $scene max] 2]"
      puts "sta $corner hold [sta::format_time [sta::worst_slack_scene $scene min] 2]"
    }
    puts "sta routed [design_is_routed -verbose]"
    puts "sta antenna_nets [check_antennas]"
    exit' | TMPDIR=/tmp "${flow[@]}" GUI_TIMING=1 open_6_final.odb >"$unit_work/check.log" 2>&1; then
    echo "pnr: $unit could not be timed (see $unit_work/check.log)"
  fi

  # Check the metrics, the reports and the timing of both corners
  if ! python3 - "$unit" "$unit_work" "$src/syn/config.mk" <<'EOF'; then
import glob
import json
import os
import re
import sys

unit, unit_work, config = sys.argv[1:4]
logs = glob.glob(f"{unit_work}/logs/asap7/*/base")
reports = glob.glob(f"{unit_work}/reports/asap7/*/base")
problems = []
if len(logs) != 1 or len(reports) != 1:
    sys.exit(f"  no single log and report folder under {unit_work}")

# Merge the metrics of every stage
metrics = {}
for path in sorted(glob.glob(logs[0] + "/*.json")):
    data = json.load(open(path))
    if isinstance(data, dict):
        metrics.update(data)
for name in ["6_finish.rpt", "5_route_drc.rpt", "drt_antennas.log", "synth_stat.txt"]:
    if not os.path.exists(f"{reports[0]}/{name}"):
        problems.append(f"report {name} missing")

# Read the timing of both corners, the routing state and the antenna check
sta = {}
for line in open(f"{unit_work}/check.log"):
    words = line.split()
    if len(words) >= 3 and words[0] == "sta":
        sta[" ".join(words[1:-1])] = words[-1]
figures = {}
for corner in ["WC", "BC"]:
    for check in ["setup", "hold"]:
        try:
            figures[f"{check} {corner}"] = float(sta[f"{corner} {check}"])
        except (KeyError, ValueError):
            problems.append(f"{check} slack at {corner} not reported")

# Judge every figure
checks = [
    ("detailedroute__route__drc_errors", lambda value: value == 0),
    ("detailedroute__antenna__violating__nets", lambda value: value == 0),
    ("finish__timing__setup__ws", lambda value: value >= 0),
    ("finish__timing__hold__ws", lambda value: value >= 0),
    ("finish__design__instance__count__stdcell", lambda value: value > 0),
    ("finish__design__instance__area", lambda value: value > 0),
]
for key, passes in checks:
    if key not in metrics:
        problems.append(f"metric {key} missing")
    elif not passes(metrics[key]):
        problems.append(f"{key} is {metrics[key]}")
for name, value in figures.items():
    if value < 0:
        problems.append(f"{name} slack {value} ps")
if "routed" not in sta:
    problems.append("routing state not reported")
elif sta["routed"] != "1":
    problems.append("unrouted nets")
if "antenna_nets" not in sta:
    problems.append("antenna check not reported")
elif sta["antenna_nets"] != "0":
    problems.append(f"antenna check gives {sta['antenna_nets']} nets")

# Print the figures for the guide
params = ""
for line in open(config):
    row = re.match(rf"^UNIT_PARAMS_{unit}-reduced\s*:=\s*(.*)$", line)
    if row:
        params = row.group(1).strip() or "(defaults)"
print(f"  parameters {params}")
print(f"  cells {metrics.get('finish__design__instance__count__stdcell')} "
      f"macros {metrics.get('finish__design__instance__count__macros')} "
      f"area {metrics.get('finish__design__instance__area')} um2")
print("  " + ", ".join(f"{name} {value:.1f}" for name, value in figures.items()))
# Give the peak memory of every step, from the closing line of each step's log
peaks = {}
for path in sorted(glob.glob(logs[0] + "/*.log")):
    for line in open(path, errors="replace"):
        found = re.search(r"Peak memory: (\d+)KB", line)
        if found:
            step = os.path.basename(path)[:-4]
            peaks[step] = max(peaks.get(step, 0), int(found.group(1)))
if peaks:
    step = max(peaks, key=peaks.get)
    print(f"  peak memory {peaks[step] / 1048576:.1f} GB in {step}")
else:
    problems.append("no peak memory in the step logs")
print(f"  routed {'yes' if sta.get('routed') == '1' else 'no'}, "
      f"DRC {metrics.get('detailedroute__route__drc_errors')}, antenna nets {sta.get('antenna_nets')}")
for problem in problems:
    print(f"  FAIL {problem}")
sys.exit(1 if problems else 0)
EOF
    echo "pnr: $unit fails its layout checks"
    failed=1
  fi
done
[ "$failed" -eq 0 ] || exit 1
echo "pnr: every unit routed and timed at both corners"
