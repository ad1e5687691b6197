# Hogchoker-BPU timing constraints

# The ASAP7 libraries count time in picoseconds. The flow takes the ABC clock
# period from the clk_period line, so that name must stay.
set clk_period 3000
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
set data_inputs [all_inputs -no_clocks]

set_input_delay -max $input_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $output_delay_max -clock clk [all_outputs]
set_output_delay -min $output_delay_min -clock clk [all_outputs]

# Asynchronous reset
# rst_n is false-pathed because it is asynchronous to clk and reaches only the
# two-flop reset synchronizer, whose job is to absorb its metastability. The
# synchronized reset is timed like any other flop output.
set_false_path -from [get_ports rst_n]
