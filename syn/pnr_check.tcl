# sign-off checks of a routed design at both corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

set failures {}

proc read_text {path} {
  if {![file exists $path]} {
    puts "pnr: failed (missing $path)"
    exit 1
  }
  set handle [open $path r]
  set text [read $handle]
  close $handle
  return $text
}

# cells and area without fill and tap cells
set block [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set cells 0
set area 0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isFiller] || [string match -nocase *tap* [$master getName]]} {
    continue
  }
  incr cells
  set area [expr {$area + double([$master getWidth]) * [$master getHeight] / $microns / $microns}]
}
puts "cells: $cells"
puts [format "area: %.1f" $area]

if {[design_is_routed]} {
  puts "routed: yes"
} else {
  puts "routed: no"
  lappend failures "unrouted nets"
}

# The router's own count after its last iteration decides. The marker report
# must exist and agree with it, because a report that is missing or cut short
# would otherwise read as clean.
set route_log [read_text $::env(LOG_DIR)/5_2_route.log]
set counts [regexp -all -inline {Number of violations = (\d+)\.} $route_log]
if {[llength $counts] == 0} {
  puts "pnr: failed (no violation count in 5_2_route.log)"
  exit 1
}
set drc_count [lindex $counts end]
set markers [regexp -all -line {^\s*violation type:} [read_text $::env(REPORTS_DIR)/5_route_drc.rpt]]
puts "drc: $drc_count"
if {$markers != $drc_count} {
  lappend failures "drc report lists $markers markers against the router's $drc_count"
}
if {$drc_count > 0} {
  lappend failures "router drc violations"
}

# extracted wires, read back so that both corners use them
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route_check.spef
read_spef $::env(RESULTS_DIR)/5_route_check.spef

# a corner without a constrained path reads as infinite slack and fails
foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  foreach {check slack} [list setup $setup hold $hold] {
    if {![string is double -strict $slack] || abs($slack) > 1e6} {
      lappend failures "no $check slack at $corner"
    } elseif {$slack < 0} {
      lappend failures "$check at $corner"
    }
  }
  puts [format "corner %s: setup %.1f ps, hold %.1f ps" $corner $setup $hold]
}

# every failing endpoint with its start point, then the worst path of each check in full
foreach {corner kind} {WC max BC max WC min BC min} {
  set paths [find_timing_paths -path_delay $kind -corner $corner -group_path_count 1000 \
    -endpoint_path_count 1 -slack_max 0]
  puts "failing $kind endpoints at $corner: [llength $paths]"
  foreach path $paths {
    puts [format "  %8.1f %s -> %s" [get_property $path slack] \
      [get_full_name [get_property $path startpoint]] [get_full_name [get_property $path endpoint]]]
  }
}
report_checks -path_delay max -corner WC -fields {fanout cap slew} -digits 1
report_checks -path_delay min -corner BC -fields {fanout cap slew} -digits 1

if {[llength $failures] > 0} {
  puts "pnr: failed ([join $failures {, }])"
  exit 1
}
puts "pnr: clean"
