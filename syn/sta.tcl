# setup timing of a synthesized netlist at the slow corner
set platform $::env(FLOW_HOME)/platforms/asap7
foreach group {AO INVBUF OA SEQ SIMPLE} {
  read_liberty [glob $platform/lib/NLDM/asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*]
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64} {
  read_liberty $platform/lib/NLDM/$macro.lib
}

read_verilog $::env(WB_NETLIST)
if {[info exists ::env(WB_TOP)]} {
  link_design $::env(WB_TOP)
} else {
  link_design wb_top
}
read_sdc $::env(WB_SDC)

# the reset net is not buffered until placement, so its paths are timed in
# make pnr only
set_false_path -from [get_ports i_rst_n]

report_worst_slack -max -digits 0
report_tns
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout} -digits 0
