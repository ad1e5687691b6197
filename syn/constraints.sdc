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

# Indirect-target predictor port
# Each path across this port group starts at a flop of one block and ends at a
# flop or RAM pin of the other within one cycle. The delays below are the
# predictor's half of each path, and the predictor's SDC gives the BPU's half
# as the matching delay on its own ports, so the two add up to 3,000 ps.

# The lookup leaves the s1 flops through the thread multiplexer of the folds
# and path, and the predictor hashes it into five RAM addresses and compares
# each row with its table's write port. Each side gets half.
set_output_delay -max 1500 -clock clk [get_ports itp_lk_*]

# itp_hit and itp_target come straight from predictor flops. The BPU compares
# the target with the s2 next PC and drives the s3 override kill, restore and
# next PC from the result, so it gets 2,400 ps.
set_input_delay -max 600 -clock clk [get_ports {itp_hit itp_target*}]

# The allocation comes from s3 and the FTQ's first-free search. itp_al_target
# and itp_al_ovr also pass through the s3 target mux and compare from
# itp_target, which leaves 1,200 ps for those after the 600 ps above. The
# predictor only writes its record RAM and valid bits and counts the block, so
# it gets 1,200 ps.
set_output_delay -max 1200 -clock clk [get_ports itp_al_*]

# The retire comes from the FTQ's liveness and oldest-entry check in u1, and
# the predictor reads its record RAM and decodes the handle into the record
# valid bits, so it gets 1,200 ps as well.
set_output_delay -max 1200 -clock clk [get_ports itp_rt_*]

# The outcome comes straight from u3 flops and feeds the whole t3 training
# computation of the predictor, so the predictor gets 2,400 ps.
set_output_delay -max 2400 -clock clk [get_ports itp_oc_*]
