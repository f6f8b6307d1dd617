# setup timing of a synthesized netlist at the slow corner
set platform $::env(FLOW_HOME)/platforms/asap7
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64} {
  read_liberty $platform/lib/NLDM/$macro.lib
}

# the constraints pick a unit's port budgets from its instance in wb_top
set ::env(DESIGN_NAME) wb_top
if {[info exists ::env(WB_TOP)]} {
  set ::env(DESIGN_NAME) $::env(WB_TOP)
}
if {![info exists ::env(WB_RTL)]} {
  set ::env(WB_RTL) [file normalize [file dirname [info script]]/../rtl]
}

read_verilog $::env(WB_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(WB_SDC)

# the reset net is not buffered until placement, so its paths are not timed here
set_false_path -from [get_ports i_rst_n]

report_worst_slack -max -digits 0
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0
