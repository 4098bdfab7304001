# 384 MHz, ASAP7 times in ps
set clock_period 2604

# Ports are budgeted as if a register sat just outside them, and a unit's
# outputs are expected to come from registers. An input can change 20 ps after
# the edge at the earliest, and the far side's hold time is covered by wiring.
set input_delay_max 100
set input_delay_min 20
set output_delay_max 100
set output_delay_min 0

create_clock -name clk -period $clock_period [get_ports i_clk]

set data_inputs [delete_from_list [all_inputs] [get_ports i_clk]]
set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
