# openroad syn/sta_unit.tcl, with TOP, OUT and LIBERTY in the environment
set platform $::env(FLOW_HOME)/platforms/asap7
foreach lib $::env(LIBERTY) { read_liberty $lib }
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
read_verilog $::env(OUT)/$::env(TOP).v
link_design $::env(TOP)
read_sdc [file join [file dirname [info script]] asap7.sdc]
puts "synthesized netlist"
report_worst_slack -max -digits 1

# buffer the high-fanout nets as the floorplan step of the flow does
repair_design -pre_placement
puts "after buffering"
report_worst_slack -max -digits 1
report_tns -digits 1
report_checks -path_delay max -digits 1 -format full
exit
