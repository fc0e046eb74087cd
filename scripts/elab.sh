#!/usr/bin/env bash
# Elaborates the design in Yosys and fails on latches, loops, undriven or multiply driven nets,
# and on registers without asynchronous reset that are not waived.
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

# Registers without asynchronous reset, against rtl/reset_waivers.txt
# Only the layout build is listed, because the full build has the same
# registers and takes twice as long to elaborate with its hierarchy kept.
echo "== registers without asynchronous reset (layout)"
log=build/elab/noreset.log
cells=build/elab/noreset_cells.txt
found=build/elab/noreset_found.txt
waived=build/elab/noreset_waived.txt
if ! yosys -q -l "$log" -p "
    read_slang -I rtl/include -G NUM_CORES=2 -G NUM_SLICES=2 --keep-hierarchy --top pst_top $files
    hierarchy -check -top pst_top
    proc
    opt_clean
    memory_collect
    tee -q -o $cells select -list t:\$*ff* t:\$mem_v2 %u t:\$adff %d t:\$adffe %d t:\$aldff %d t:\$aldffe %d t:\$dffsr %d t:\$dffsre %d
  " >/dev/null; then
  echo "reset check: FAILED, yosys did not finish, see $log"
  exit 1
fi

# Name each register by module and signal, one line per register
sed -E 's/^([^$/]+)[^/]*\/(\$driver\$)?/\1 | /; s/\[[^]]*\]$//' "$cells" | sort -u >"$found"
if grep -E '\| \$|^[^|]*$' "$found"; then
  echo "reset check: FAILED, the cells above have no register name"
  status=1
fi

# Read the waivers, each with a reason
[ -f rtl/reset_waivers.txt ] || { echo "reset check: FAILED, rtl/reset_waivers.txt is missing"; exit 1; }
entries=$(grep -vE '^\s*(#|$)' rtl/reset_waivers.txt || true)
unreasoned=$(echo "$entries" | awk -F'|' 'NF && (NF != 3 || $3 !~ /[^ ]/)')
if [ -n "$unreasoned" ]; then
  echo "reset check: FAILED, waivers without module, register and reason:"
  echo "$unreasoned"
  status=1
fi
echo "$entries" | awk -F'|' 'NF {gsub(/^ +| +$/, "", $1); gsub(/^ +| +$/, "", $2); print $1 " | " $2}' |
  sort -u >"$waived"

echo "registers without reset: $(wc -l <"$found") found, $(wc -l <"$waived") listed in rtl/reset_waivers.txt"
missing=$(comm -23 "$found" "$waived")
stale=$(comm -13 "$found" "$waived")
if [ -n "$missing" ]; then
  echo "reset check: FAILED, registers without reset and without a waiver:"
  echo "$missing"
  status=1
fi
if [ -n "$stale" ]; then
  echo "reset check: FAILED, waivers that match no register:"
  echo "$stale"
  status=1
fi
[ -z "$missing$stale" ] && echo "reset check: every register without reset is waived"
exit $status
