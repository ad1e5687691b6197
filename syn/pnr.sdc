# Hogchoker-BPU unit constraints for place and route

# Times in ps. The flow takes the ABC clock period from clk_period.
set clk_period 3000
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# rst_n of a unit is the synchronized reset from hc_rst_sync, so it is timed
# like any other input and gets recovery and removal checks.
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]
