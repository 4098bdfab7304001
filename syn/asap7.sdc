# 384 MHz, ASAP7 times in ps
set clock_period 2604
set io_delay 100

create_clock -name clk -period $clock_period [get_ports i_clk]
set_input_delay $io_delay -clock clk [delete_from_list [all_inputs] [get_ports {i_clk i_rst_n}]]
set_output_delay $io_delay -clock clk [all_outputs]

# the reset net is unbuffered before placement, so only data pins are timed here
set_false_path -from [get_ports i_rst_n]

# a unit's hold enable comes from one register in its parent and reaches every
# register of the unit, so it is buffered as a tree in layout and left out here
if {[llength [get_ports -quiet i_advance]] > 0} {
  set_false_path -from [get_ports i_advance]
}
