#!/usr/bin/env bash
# Slow-corner timing of a netlist
# Usage: syn/sta.sh NETLIST [TOP]
set -euo pipefail
root=$(cd "$(dirname "$0")/.." && pwd)
netlist=$1
top=${2:-pst_top}
[ -f "$netlist" ] || { echo "sta: no netlist $netlist"; exit 1; }

# Take the corner's libraries from the flow
libs=$(make -s -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" \
  print-WC_LIB_FILES 2>/dev/null | sed -n 's/^WC_LIB_FILES: //p')
[ -n "$libs" ] || { echo "sta: no Liberty files for the WC corner"; exit 1; }

script=$(mktemp /tmp/pst_sta.XXXXXX.tcl)
trap 'rm -f "$script"' EXIT
{
  for lib in $libs; do echo "read_liberty $lib"; done
  cat <<EOF
read_verilog $netlist
link_design $top
read_sdc $root/syn/constraint.sdc
EOF
  cat <<'EOF'
# The synthesized reset net drives every control flop with no buffer tree, so its
# recovery and removal checks mean nothing before placement. They are timed in layout.
set_false_path -from [get_ports rst_n]

set period [get_property [get_clocks clk] period]
set near [expr {0.1 * $period}]
puts "clock_period_ps $period"

# Rank every endpoint
set ends [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -unique_paths_to_endpoint]
puts "endpoints [llength $ends]"
if {[llength $ends] == 0} { puts "sta: no timed endpoints"; exit 1 }

# Sort the endpoints by the unit that holds them
proc unit_of {pin} {
  set parts [split [string map {"\\" ""} [get_full_name $pin]] "/"]
  if {[llength $parts] == 1} { return "(ports)" }
  if {[llength $parts] == 2} { return "(top level)" }
  return [lindex $parts 0]
}
array set worst {}
array set failing {}
array set near_count {}
array set count {}
array set worst_end {}
set tns 0.0
set worst_all 1e30
foreach end $ends {
  set slack [get_property $end slack]
  if {$slack < $worst_all} { set worst_all $slack }
  set unit [unit_of [get_property $end endpoint]]
  if {![info exists count($unit)]} {
    set count($unit) 0
    set failing($unit) 0
    set near_count($unit) 0
    set worst($unit) 1e30
  }
  incr count($unit)
  if {$slack < 0} {
    incr failing($unit)
    set tns [expr {$tns + $slack}]
  }
  if {$slack < $near} { incr near_count($unit) }
  if {$slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_end($unit) $end
  }
}

puts "== worst setup slack by unit (WC)"
puts [format "%-28s %10s %8s %8s %10s" instance endpoints failing near worst_ps]
set units [lsort -command {apply {{a b} {
  upvar #0 worst w
  expr {$w($a) < $w($b) ? -1 : ($w($a) > $w($b) ? 1 : 0)}
}}} [array names worst]]
foreach unit $units {
  puts [format "%-28s %10d %8d %8d %10.1f" $unit $count($unit) $failing($unit) \
    $near_count($unit) $worst($unit)]
}
puts [format "worst_slack %.1f" $worst_all]
puts [format "tns %.1f" $tns]

puts "== worst 20 endpoints"
foreach end [lrange $ends 0 19] {
  puts [format "%10.1f  %s -> %s" [get_property $end slack] \
    [get_full_name [get_property $end startpoint]] [get_full_name [get_property $end endpoint]]]
}

puts "== worst path of every unit under [format %.0f $near] ps slack"
foreach unit $units {
  if {$worst($unit) >= $near} { continue }
  puts "-- $unit"
  sta::report_path_end $worst_end($unit)
}
# List the paths that leave one unit and enter another, each endpoint once
# with its worst crossing path. The search runs through the input and output
# pins of every unit, so it finds a crossing path even where a worse path of
# the endpoint's own unit ends at the same flop.
array set cross_slack {}
array set cross_text {}
set cross_bound 1e30
proc find_crossings {limit count} {
  upvar #0 cross_slack cross_slack cross_text cross_text cross_bound cross_bound
  set options [list -group_path_count $count -endpoint_path_count 1 -unique_paths_to_endpoint]
  if {$limit ne ""} { lappend options -slack_max $limit }
  foreach inst [get_cells * -filter "is_hierarchical"] {
    foreach direction {input output} {
      set pins [get_pins -of_objects $inst -filter "direction == $direction"]
      if {[llength $pins] == 0} { continue }
      set paths [find_timing_paths -path_delay max -through $pins {*}$options]
      # A full list may hide crossings, but none worse than its last path
      if {[llength $paths] >= $count} {
        set last [get_property [lindex $paths end] slack]
        if {$last < $cross_bound} { set cross_bound $last }
      }
      foreach path $paths {
        set from [unit_of [get_property $path startpoint]]
        set to [unit_of [get_property $path endpoint]]
        if {$from eq $to || $from eq "(ports)" || $to eq "(ports)"} { continue }
        set slack [get_property $path slack]
        set end [get_full_name [get_property $path endpoint]]
        if {[info exists cross_slack($end)] && $cross_slack($end) <= $slack} { continue }
        set cross_slack($end) $slack
        set cross_text($end) [format "%10.1f  %s -> %s  (%s -> %s)" $slack $from $to \
          [get_full_name [get_property $path startpoint]] $end]
      }
    }
  }
  return [lsort -command {apply {{a b} {
    upvar #0 cross_slack s
    expr {$s($a) < $s($b) ? -1 : ($s($a) > $s($b) ? 1 : 0)}
  }}} [array names cross_slack]]
}

puts "== paths between units under [format %.0f $near] ps slack"
set cross_ends [find_crossings $near 1000000]
foreach end $cross_ends { puts $cross_text($end) }
puts "paths_between_units [llength $cross_ends]"

# Search again without the slack limit when fewer than ten paths are under it.
# Each pin set gives its worst 1,000 endpoints, and the list is exact when
# its tenth path is no worse than the last path of every full pin set.
puts "== worst 10 paths between units"
if {[llength $cross_ends] < 10} { set cross_ends [find_crossings "" 1000] }
foreach end [lrange $cross_ends 0 9] { puts $cross_text($end) }
set tenth [expr {[llength $cross_ends] >= 10 ? $cross_slack([lindex $cross_ends 9]) : 1e30}]
puts "worst_10_exact [expr {$tenth <= $cross_bound ? "yes" : "no"}]"
puts "== end of timing report"
EOF
} >"$script"
sta -no_splash -exit "$script"
