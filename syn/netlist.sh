#!/usr/bin/env bash
# Gate-level checks of the layout build
# Usage: syn/netlist.sh reset|test
#   reset runs dv/netlist/tb_reset.v on the netlist in Icarus, test runs the top-level
#   smoke test on it in Verilator. PST_NETLIST=file checks another netlist of the same
#   build, such as an edited copy, and skips synthesis. PST_ICARUS_LIMIT and
#   PST_VERILATOR_LIMIT set the build time limits in seconds (default 7200 each), and
#   PST_JOBS the Verilator and make jobs (default 2).
# Icarus reads the netlist written as gate instances with the Yosys cell library, because
# it elaborates hundreds of thousands of assignments in one module far more slowly.
set -euo pipefail
cd "$(dirname "$0")/.."
root=$PWD
check=${1:-}
work=$root/build/netlist
cores=2
slices=2
walkers=8
jobs=${PST_JOBS:-2}
[ "$check" = reset ] || [ "$check" = test ] || { echo "usage: syn/netlist.sh reset|test"; exit 1; }
for tool in yosys iverilog vvp verilator /usr/bin/time; do
  command -v "$tool" >/dev/null || { echo "netlist: $tool not found"; exit 1; }
done
clang=$(command -v clang++ || command -v clang++-14 || true)
[ "$check" = reset ] || [ -n "$clang" ] || { echo "netlist: clang++ not found"; exit 1; }
mkdir -p "$work"
default=$work/pst_layout$([ "$check" = reset ] && echo _gates || true).v
netlist=${PST_NETLIST:-$default}
simcells=$(yosys-config --datdir)/simcells.v
files=$(grep -v '^+incdir' rtl/pst_full.f | tr '\n' ' ')

# Keep pst_sram_1p a black box, so that simulation uses its behavioural model as the
# layout flow uses a macro, and drop initial values as the flow does.
slang_args="-D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions --top pst_top -I rtl/include \
  -G NUM_CORES=$cores -G NUM_SLICES=$slices -G NUM_WALKERS=$walkers --blackboxed-module pst_sram_1p \
  --map-keyword-version 1364-2005+rtl/*.v"
recipe="
  read_slang $slang_args $files
  setattr -unset init
  hierarchy -check -top pst_top
  synth -top pst_top -flatten -noabc
  setattr -unset init
  check -assert
  stat
  splitnets
  opt_clean
  write_verilog -noattr $work/pst_layout_raw.v
  write_verilog -noattr -noexpr $work/pst_layout_gates_raw.v
"

# Synthesize when the netlist is missing, older than the RTL or made by other commands.
# Hold a lock, so that both checks started together synthesize once, and replace each form
# only when it is complete, so that a check already running keeps its netlist.
exec 9>"$work/synth.lock"
flock 9
if [ -z "${PST_NETLIST:-}" ] && { [ ! -s "$netlist" ] ||
  [ -n "$(find rtl \( -name '*.v' -o -name '*.vh' \) -newer "$netlist" | head -1)" ] ||
  [ "$(cat "$work/synth_recipe.txt" 2>/dev/null)" != "$(printf '%s' "$recipe")" ]; }; then
  echo "== synthesis of pst_top ($cores cores, $slices slices, $walkers walkers), log in $work/synth.log"
  start=$(date +%s)
  rm -f "$work/synth_recipe.txt"
  if ! nice -n 10 yosys -q -l "$work/synth.log" -p "$recipe" >/dev/null; then
    echo "netlist: synthesis failed (see $work/synth.log)"
    exit 1
  fi

  # Give the top its parameters back, because the testbenches instantiate and bind by them,
  # and keep only DEPTH and WIDTH on the RAMs, because the black box carries every localparam
  for form in pst_layout pst_layout_gates; do
    awk -v cores=$cores -v slices=$slices -v walkers=$walkers '
      /^module pst_top\(/ { header = 1 }
      header && /\);$/ {
        print
        print "  parameter NUM_CORES = " cores ";"
        print "  parameter NUM_SLICES = " slices ";"
        print "  parameter NUM_WALKERS = " walkers ";"
        header = 0
        next
      }
      /^  pst_sram_1p #\($/ { ram = 1; depth = ""; width = ""; print; next }
      ram && /^    \.(DEPTH|WIDTH)\(/ {
        value = $0
        sub(/^ *\.[A-Z]+\(/, "", value)
        sub(/\),?$/, "", value)
        if ($0 ~ /DEPTH/) depth = value; else width = value
        next
      }
      ram && /^    \./ { next }
      ram {
        print "    .DEPTH(" depth "),"
        print "    .WIDTH(" width ")"
        ram = 0
      }
      { print }
    ' "$work/${form}_raw.v" >"$work/$form.tmp"
    rams=$(grep -c '^  pst_sram_1p #($' "$work/$form.tmp" || true)
    if ! grep -q "parameter NUM_WALKERS = $walkers;" "$work/$form.tmp" || [ "$rams" -eq 0 ] ||
      [ "$(grep -cE '^    \.(DEPTH|WIDTH)\([0-9]' "$work/$form.tmp")" -ne $((2 * rams)) ]; then
      echo "netlist: the top header or a RAM instance was not found in the netlist"
      exit 1
    fi
    mv "$work/$form.tmp" "$work/$form.v"
  done
  echo "   $(grep -m1 -E '^ +[0-9]+ cells$' "$work/synth.log" | tr -s ' ') in $(($(date +%s) - start)) s," \
    "$(grep -o 'MEM: [0-9.]* MB peak' "$work/synth.log" | tail -1)"

  # List the flops without asynchronous reset by the register they come from
  python3 dv/netlist/flop_groups.py "$work/pst_layout_gates.v" "$work/flops_without_reset.txt" |
    sed 's/^/   /'
  printf '%s' "$recipe" >"$work/synth_recipe.txt"
fi
flock -u 9
[ -s "$netlist" ] || { echo "netlist: $netlist missing"; exit 1; }
tag=$(basename "$netlist" .v)

# Start from X in Icarus, reset and check the control outputs
if [ "$check" = reset ]; then
  echo "== reset from X in Icarus on $netlist"

  # Leave out the nodangle pass of the Icarus compiler. Its event scan took most of the
  # compile time of one unit's netlist and grows faster than the flop count, and leaving
  # it out only keeps unused nets in the simulation.
  base=$work/ivl_base_$tag
  ivl_dir=$(dirname "$(readlink -f "$(command -v iverilog)")")/../lib/ivl
  [ -f "$ivl_dir/vvp.conf" ] || { echo "netlist: $ivl_dir/vvp.conf not found"; exit 1; }
  rm -rf "$base"
  mkdir -p "$base"
  ln -s "$(cd "$ivl_dir" && pwd)"/* "$base"/
  rm "$base/vvp.conf"
  grep -v '^functor:nodangle$' "$ivl_dir/vvp.conf" >"$base/vvp.conf"

  if ! /usr/bin/time -f "   compiled in %e s, %M kB peak" timeout "${PST_ICARUS_LIMIT:-7200}" \
    iverilog -B "$base" -g2005 -o "$work/tb_reset_$tag.vvp" -I rtl/include -s tb_reset -P tb_reset.NUM_CORES=$cores \
    dv/netlist/tb_reset.v "$netlist" rtl/pst_sram_1p.v "$simcells" >"$work/reset_build_$tag.log" 2>&1; then
    tail -20 "$work/reset_build_$tag.log"
    echo "netlist: Icarus build failed or ran past ${PST_ICARUS_LIMIT:-7200} s"
    exit 1
  fi
  tail -1 "$work/reset_build_$tag.log"
  /usr/bin/time -f "   ran in %e s, %M kB peak" vvp -n "$work/tb_reset_$tag.vvp" 2>&1 | tee "$work/reset_$tag.log"
  grep -q "^NETLIST RESET PASSED" "$work/reset_$tag.log" && ! grep -q "^NETLIST RESET FAILED" "$work/reset_$tag.log" ||
    { echo "netlist: reset check failed on $netlist"; exit 1; }
  exit 0
fi

# Run the two-core smoke test on the netlist in Verilator
echo "== top-level smoke test in Verilator on $netlist"
obj=$work/tb_top_$tag

# Compile through ccache, so that a rebuild of an unchanged netlist reuses its objects. An
# edited copy usually changes the model header, and then every file is compiled again.
if command -v ccache >/dev/null; then
  export OBJCACHE=ccache
  export CCACHE_DIR=$work/ccache
  ccache -M 8G >/dev/null
fi

# Translate the netlist and testbench, each generated file on its own
start=$(date +%s)
if ! /usr/bin/time -f "   translated in %e s, %M kB peak" timeout "${PST_VERILATOR_LIMIT:-7200}" \
  nice -n 10 verilator --cc --exe --main --timing --assert -j "$jobs" --output-groups 0 \
  -O1 -Wno-fatal -Wno-lint -Wno-style --x-assign unique --x-initial unique \
  --top-module tb_top -GNUM_CORES=$cores -GNUM_SLICES=$slices -GNUM_WALKERS=$walkers \
  -f dv/netlist/tb.f "$netlist" -Mdir "$obj" -o sim >"$work/test_build_$tag.log" 2>&1; then
  grep -E "%Error" "$work/test_build_$tag.log" | head -20
  tail -2 "$work/test_build_$tag.log"
  echo "netlist: Verilator failed or ran past ${PST_VERILATOR_LIMIT:-7200} s (see $work/test_build_$tag.log)"
  exit 1
fi
tail -1 "$work/test_build_$tag.log"

# Compile with clang at -O0. gcc 12 spent 54 s and 9 GB on one 2 MB file of long XOR
# chains (in overload resolution), where clang takes 10 s and 0.3 GB, and -O1 triples the
# compile time of a test this short. Verilator names the header for gcc, so clang is given
# it with -include-pch. The make runs on its own, so that the 4 GB Verilator process is
# not held during the compile.
left=$((${PST_VERILATOR_LIMIT:-7200} - $(date +%s) + start))
[ "$left" -gt 0 ] || { echo "netlist: no time left of ${PST_VERILATOR_LIMIT:-7200} s for the C++ compile"; exit 1; }
if ! /usr/bin/time -f "   compiled in %e s, %M kB peak" \
  timeout "$left" \
  nice -n 10 make -C "$obj" -f Vtb_top.mk -j "$jobs" OPT_FAST=-O0 OPT_SLOW=-O0 CXX="$clang" \
  CFG_CXXFLAGS_COROUTINES=-std=gnu++20 "VK_PCH_I_FAST=-include-pch Vtb_top__pch.h.fast.gch" \
  "VK_PCH_I_SLOW=-include-pch Vtb_top__pch.h.slow.gch" >>"$work/test_build_$tag.log" 2>&1; then
  grep -E "error:|Killed" "$work/test_build_$tag.log" | head -20
  tail -2 "$work/test_build_$tag.log"
  echo "netlist: C++ compile failed or ran past ${PST_VERILATOR_LIMIT:-7200} s (see $work/test_build_$tag.log)"
  exit 1
fi
tail -1 "$work/test_build_$tag.log"

# Run the smoke test from random flop values
/usr/bin/time -f "   ran in %e s, %M kB peak" timeout 3600 "$obj/sim" +verilator+rand+reset+2 \
  +verilator+seed+1 +test=smoke +seed=31 2>&1 | tee "$work/test_$tag.log"
grep -q "^TEST PASSED" "$work/test_$tag.log" &&
  ! grep -q -e "TEST FAILED" -e "%Error" -e "%Fatal" "$work/test_$tag.log" ||
  { echo "netlist: smoke test failed on $netlist"; exit 1; }
echo "netlist: smoke test passed on $netlist"
