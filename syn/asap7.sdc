# 384 MHz, ASAP7 times in ps
# the flow takes abc's delay target from a variable named clk_period
set clk_period 2604

# Ports are budgeted as if a register sat just outside them, and a unit's
# outputs are expected to come from registers. An input can change 20 ps after
# the edge at the earliest, and the far side's hold time is covered by wiring.
set input_delay_max 100
set input_delay_min 20
set output_delay_max 100
set output_delay_min 0

create_clock -name clk -period $clk_period [get_ports i_clk]

# The register outside a port hangs on the same clock tree as the unit's own
# registers, so port delays count from the clock at one of the unit's register
# clock pins. With an ideal clock that is the edge itself. After clock tree
# synthesis it adds the insertion delay. Without it every input would need that
# delay in hold buffers, and every output would lose it from its setup budget.
# Macros count as registers in OpenSTA but get a clock subtree of their own, so
# the reference is a flip-flop.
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
