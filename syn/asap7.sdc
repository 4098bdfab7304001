# 384 MHz, ASAP7 times in ps, loads in fF
# the flow takes abc's delay target from a variable named clk_period
set clk_period 2604

# Port budgets shared by every unit. A unit's outputs settle within
# output_settle of the edge, and its inputs are taken to arrive at
# input_arrival, which leaves the difference for the wiring between units and
# the skew between their clock trees. No unit has a path from an input to an
# output other than from its reset, so the two halves cover every path between
# units. The reset input goes to the unit's own reset register and gates the
# handshakes of the block's ports, and it comes from the system's reset
# register. For hold, outputs change no earlier than output_hold after the
# edge, and inputs are taken to change no earlier than input_hold, which is
# that less the skew between units.
set output_settle 400
set input_arrival 800
set reset_arrival 200
set output_hold 70
set input_hold 20
set driving_cell BUFx2_ASAP7_75t_R
set output_load 10.0

create_clock -name clk -period $clk_period [get_ports i_clk]

# The register outside a port hangs on the same clock tree as the unit's own
# registers, so port delays count from the clock at one of the unit's register
# clock pins. With an ideal clock that is the edge itself. After clock tree
# synthesis it adds the insertion delay. Macros count as registers in OpenSTA
# but get a clock subtree of their own, so the reference is a flip-flop.
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    set reference_pin $pin
    break
  }
}

set reset_inputs [get_ports -quiet i_rst_n]
set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set data_inputs [delete_from_list $data_inputs $reset_inputs]
set_input_delay -max $input_arrival -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_hold -clock clk -reference_pin $reference_pin $data_inputs
if {[llength $reset_inputs] > 0} {
  set_input_delay -max $reset_arrival -clock clk -reference_pin $reference_pin $reset_inputs
  set_input_delay -min $input_hold -clock clk -reference_pin $reference_pin $reset_inputs
}
set_output_delay -max [expr {$clk_period - $output_settle}] -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min [expr {-$output_hold}] -clock clk -reference_pin $reference_pin [all_outputs]

set_driving_cell -lib_cell $driving_cell [delete_from_list [all_inputs] [get_ports i_clk]]
set_load $output_load [all_outputs]

# The antenna sources ignore o_ant_tready (interface specification, Antenna
# streams), and the drop decision inside the ingress uses the same logic, so
# the port only reports what happened in the cycle. It is given the whole
# cycle less the system's register setup instead of the unit budget.
set monitor_settle 2400
set_output_delay -max [expr {$clk_period - $monitor_settle}] -clock clk -reference_pin $reference_pin \
  [get_ports -quiet o_ant_tready*]

