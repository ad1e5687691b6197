# Hogchoker indirect-target predictor timing constraints

# Times in ps. The flow takes the ABC clock period from clk_period.
set clk_period 3000
set input_delay_max 600
set input_delay_min 50
set output_delay_max 600
set output_delay_min 50

create_clock -name clk -period $clk_period [get_ports clk]

# Port delays
# The delays count from the clock at one of the predictor's own flops, as in
# the unit layouts. The clock is ideal in synthesis, so there the reference
# changes nothing, and the same file serves both.
set data_inputs [all_inputs -no_clocks]
set reference [lindex [all_registers -clock_pins] 0]

set_input_delay -max $input_delay_max -clock clk -reference_pin $reference $data_inputs
set_input_delay -min $input_delay_min -clock clk -reference_pin $reference $data_inputs
set_output_delay -max $output_delay_max -clock clk -reference_pin $reference [all_outputs]
set_output_delay -min $output_delay_min -clock clk -reference_pin $reference [all_outputs]

# BPU port
# Each path across this port group starts at a flop of one block and ends at a
# flop or RAM pin of the other within one cycle. The delays below are the
# BPU's half of each path, and the BPU's SDC gives the predictor's half as the
# matching delay on its own ports, so the two add up to 3,000 ps.

# The lookup leaves the BPU's s1 flops through its thread multiplexer, and we
# hash it into five RAM addresses and compare each row with its table's write
# port. Each side gets half.
set_input_delay -max 1500 -clock clk -reference_pin $reference [get_ports itp_lk_*]

# itp_hit and itp_target come straight from our i3 flops. The BPU compares the
# target with its s2 next PC and drives the s3 override kill, restore and next
# PC from the result, so it gets 2,400 ps.
set_output_delay -max 2400 -clock clk -reference_pin $reference [get_ports {itp_hit itp_target*}]

# The allocation comes from the BPU's s3 and FTQ first-free search, and
# itp_al_target and itp_al_ovr also pass through its s3 target mux and compare
# from our itp_target. We only write the record RAM and valid bits and count
# the block, so the BPU gets 1,800 ps.
set_input_delay -max 1800 -clock clk -reference_pin $reference [get_ports itp_al_*]

# The retire comes from the FTQ's liveness and oldest-entry check in u1, and
# we read the record RAM and decode the handle into the record valid bits, so
# the BPU gets 1,800 ps as well.
set_input_delay -max 1800 -clock clk -reference_pin $reference [get_ports itp_rt_*]

# The outcome comes straight from the BPU's u3 flops and feeds our whole t3
# training computation, so the BPU gets 600 ps.
set_input_delay -max 600 -clock clk -reference_pin $reference [get_ports itp_oc_*]

# Asynchronous reset
# rst_n is false-pathed because it is asynchronous to clk and reaches only the
# two-flop reset synchronizer, whose job is to absorb its metastability. The
# synchronized reset is timed like any other flop output.
set_false_path -from [get_ports rst_n]
