# sign-off checks of the routed reduced build at both corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 5_route.odb 5_route.sdc
set_propagated_clock [all_clocks]

# extracted wires, read back so that both corners use them
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/5_route_check.spef
read_spef $::env(RESULTS_DIR)/5_route_check.spef

set failures {}

if { ![design_is_routed] } {
  lappend failures "unrouted nets"
}

# the router writes one violation header per marker
set drc_count 0
set drc_report $::env(REPORTS_DIR)/5_route_drc.rpt
if { [file exists $drc_report] } {
  set handle [open $drc_report r]
  foreach line [split [read $handle] "\n"] {
    if { [string match "violation type:*" [string trim $line]] } {
      incr drc_count
    }
  }
  close $handle
}
puts "router drc violations: $drc_count"
if { $drc_count > 0 } {
  lappend failures "router drc violations"
}

foreach corner {WC BC} {
  set scene [sta::find_scene $corner]
  set setup [expr {[sta::worst_slack_scene $scene max] * 1e12}]
  set hold [expr {[sta::worst_slack_scene $scene min] * 1e12}]
  puts [format "corner %s: worst setup slack %.1f ps, worst hold slack %.1f ps" $corner $setup $hold]
  if { $setup < 0 } {
    lappend failures "setup at $corner"
  }
  if { $hold < 0 } {
    lappend failures "hold at $corner"
  }
}

if { [llength $failures] > 0 } {
  puts "pnr: failed ([join $failures {, }])"
  exit 1
}
puts "pnr: clean"
