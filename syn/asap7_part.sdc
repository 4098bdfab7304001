# 384 MHz, ASAP7 times in ps
# the flow takes abc's delay target from a variable named clk_period
set clk_period 2604

# Parts of a unit that are synthesized on their own, and the black boxes of a
# unit's shell, meet at boundaries inside the unit. Their ports are budgeted as
# if a register sat just outside them, and the paths that cross a boundary are
# added up from the two runs. These budgets are not the unit's.
set input_delay_max 100
set input_delay_min 20
set output_delay_max 100
set output_delay_min 0

create_clock -name clk -period $clk_period [get_ports i_clk]

# port delays count from the clock at one of the part's flip-flops, as in asap7.sdc
set reference_pin ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {![get_property [get_cells -of_objects $pin] is_memory]} {
    set reference_pin $pin
    break
  }
}

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_delay_max -clock clk -reference_pin $reference_pin $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference_pin $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference_pin [all_outputs]
