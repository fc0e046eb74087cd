#!/usr/bin/env bash
# Synthesis and slow-corner timing
# Usage: syn/synth.sh [layout|full|unit] [normal|reduced], units as in syn/config.mk
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
build=${1:-layout}
size=${2:-normal}
# Map the whole-design builds with the flow's area script, because the speed
# script takes about an hour on pst_pwc alone.
abc_area=${PST_ABC_AREA:-$(case $build in layout | full) echo 1 ;; *) echo 0 ;; esac)}
nickname=pst_$build$([ "$size" = reduced ] && echo _reduced || true)
work=$root/build/synth/${nickname#pst_}$([ "$abc_area" = 1 ] && echo _area || true)
mkdir -p "$work"
cd "$work"
command -v yosys >/dev/null && command -v sta >/dev/null && [ -n "${FLOW_HOME:-}" ] ||
  { echo "synth: yosys, sta or FLOW_HOME missing"; exit 1; }

top=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PST_BUILD="$build" \
  PST_SIZE="$size" print-DESIGN_NAME 2>/dev/null | sed -n 's/^DESIGN_NAME: //p')
[ -n "$top" ] || { echo "synth: unknown build $build"; exit 1; }
# Let slang share one module between instances with equal parameters. It
# otherwise copies a unit per instance, and the full build would map sixteen
# L1 TLBs and four slices separately.
slang_args=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" PST_BUILD="$build" \
  PST_SIZE="$size" print-SYNTH_SLANG_ARGS 2>/dev/null | sed -n 's/^SYNTH_SLANG_ARGS: //p')
slang_args="$slang_args --disable-instance-caching=false"
results=$work/results/asap7/$nickname/base
reports=$work/reports/asap7/$nickname/base
netlist=$results/1_2_yosys.v

# Synthesize with the flow
echo "== synthesis of the $build build, $size size (top $top, ABC_AREA=$abc_area), log in $work/synth.log"
rm -f "$netlist" "$results/1_1_yosys_canonicalize.rtlil"
if ! TMPDIR=/tmp make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  PST_BUILD="$build" PST_SIZE="$size" WORK_HOME="$work" NUM_CORES=2 SYNTH_SLANG_ARGS="$slang_args" \
  ABC_AREA="$abc_area" "$netlist" >synth.log 2>&1; then
  grep -E "ERROR|Error" synth.log | head -20
  echo "synth: synthesis failed"
  exit 1
fi
[ -f "$netlist" ] && [ -f "$reports/synth_stat.txt" ] || { echo "synth: no netlist or cell report"; exit 1; }

# List the unit modules that elaboration built
echo "== modules after elaboration"
grep '^module ' "$results/1_1_yosys_canonicalize.rtlil" | grep -v '_ASAP7_\|fakeram' |
  sed 's/^module \\//; s/\$.*//' | sort | uniq -c | tee modules.txt

# Count cells by unit
echo "== cell count"
python3 - "$reports/synth_stat.txt" "$top" <<'EOF' | tee cells.txt
import re
import sys

stat_path, top = sys.argv[1], sys.argv[2]
local = {}
summary = {}
module = None
header = None
for line in open(stat_path):
    title = re.match(r"^=== (.*) ===$", line.strip())
    if title:
        module = title.group(1).lstrip("\\")
        header = None
        if module != "design hierarchy":
            local[module] = {"cells": 0, "types": {}, "subs": {}}
        continue
    row = re.match(r"^\s+(\d+)\s+(\S+) (\s*)(\S+)\s*$", line)
    if not row or module is None:
        continue
    count, indent, name = int(row.group(1)), len(row.group(3)), row.group(4).lstrip("\\")
    if module == "design hierarchy":
        if indent == 0 and name not in summary:
            summary[name] = count
        continue
    if indent == 0:
        header = name
        if name == "cells":
            local[module]["cells"] = count
    elif header == "cells":
        local[module]["types"][name] = count
    elif header == "submodules":
        local[module]["subs"][name] = count


def kind(cell):
    if cell.startswith("fakeram"):
        return "macros"
    if re.match(r"(DFF|ASYNC_DFF|SDF)", cell):
        return "flops"
    if re.match(r"(DHL|DLL)", cell):
        return "latches"
    return "logic"


totals = {}


def total(name):
    if name not in totals:
        figures = {"cells": local[name]["cells"], "flops": 0, "latches": 0, "macros": 0}
        for cell, count in local[name]["types"].items():
            if kind(cell) != "logic":
                figures[kind(cell)] += count
        for sub, count in local[name]["subs"].items():
            for key, value in total(sub).items():
                figures[key] += count * value
        totals[name] = figures
    return totals[name]


# Check the sums against Yosys
if top not in local:
    sys.exit(f"cells: no section for {top}")
whole = total(top)
# A top without submodules has no hierarchy section, and its own count is the total
if summary.get(top, local[top]["cells"] if not local[top]["subs"] else None) != whole["cells"]:
    sys.exit(f"cells: summed {whole['cells']} cells but Yosys reports {summary.get(top)}")

# Group instances by unit
units = {}
for sub, count in local[top]["subs"].items():
    unit = sub.split("$")[0]
    entry = units.setdefault(unit, {"instances": 0, "cells": 0, "flops": 0, "macros": 0, "largest": 0})
    figures = total(sub)
    entry["instances"] += count
    entry["cells"] += count * figures["cells"]
    entry["flops"] += count * figures["flops"]
    entry["macros"] += count * figures["macros"]
    entry["largest"] = max(entry["largest"], figures["cells"])
print(f"{'unit':<16}{'instances':>10}{'cells':>10}{'largest':>10}{'flops':>10}{'macros':>8}")
for unit, entry in sorted(units.items(), key=lambda item: -item[1]["cells"]):
    print(f"{unit:<16}{entry['instances']:>10}{entry['cells']:>10}{entry['largest']:>10}"
          f"{entry['flops']:>10}{entry['macros']:>8}")
print(f"{'(top level)':<16}{1:>10}{local[top]['cells']:>10}")
print(f"total cells {whole['cells']} flops {whole['flops']} latches {whole['latches']} macros {whole['macros']}")
EOF
grep -q "^total cells" cells.txt || { echo "synth: cell count incomplete"; exit 1; }

# Time the netlist
echo "== timing at the slow corner"
"$root/syn/sta.sh" "$netlist" "$top" >sta.log 2>&1 || true
sed -n '/^clock_period_ps/,$p' sta.log
for section in "== worst setup slack by unit" "^worst_slack" "== worst 20 endpoints" "^paths_between_units" \
  "== worst 10 paths between units" "^worst_10_exact" "== end of timing report"; do
  grep -q "$section" sta.log || { echo "synth: timing report lacks '$section' (see $work/sta.log)"; exit 1; }
done

slack=$(awk '/^worst_slack/ {print $2}' sta.log)
if awk -v s="$slack" 'BEGIN {exit !(s < 0)}'; then
  echo "synth: setup not met at the slow corner, worst slack $slack ps"
  exit 2
fi
# Fail under the unplaced margin of a tenth of the period, which placement and wires use up
margin=$(awk '/^clock_period_ps/ {printf "%.0f", $2 / 10}' sta.log)
[ -n "$margin" ] || { echo "synth: timing report lacks the clock period (see $work/sta.log)"; exit 1; }
if awk -v s="$slack" -v m="$margin" 'BEGIN {exit !(s < m)}'; then
  echo "synth: setup met at the slow corner, but worst slack $slack ps is under the $margin ps margin"
  exit 3
fi
echo "synth: setup met at the slow corner with the $margin ps margin, worst slack $slack ps"
