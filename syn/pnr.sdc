# Hogchoker-BPU unit constraints for place and route

# Times in ps. The flow takes the ABC clock period from clk_period.
set clk_period 3000
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# The port delays count from the clock at one of the unit's own flops,
# because the neighbouring units hang on the same clock tree. Counted from
# the ideal clock, hc_tage with its 500 ps tree at the fast corner failed
# hold at about 8,000 endpoints fed from its ports.
# rst_n of a unit is the synchronized reset from hc_rst_sync, so it is timed
# like any other input and gets recovery and removal checks.
set data_inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -clock_pins] 0]

set_input_delay -max $input_delay_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference [all_outputs]
