# Ronda-LSU timing constraints

# Times in ps, loads in fF
set clock_period 2500
set input_delay_max 1000
set input_delay_min 200
set output_delay_max 1000
set output_delay_min -190

# Clock
create_clock -name clk_i -period $clock_period [get_ports clk_i]
set_clock_uncertainty -setup 100 [get_clocks clk_i]
set_clock_uncertainty -hold 20 [get_clocks clk_i]
set_clock_transition 20 [get_clocks clk_i]

# Port groups
set clock_port [get_ports clk_i]
set reset_port [get_ports rst_ni]
set data_inputs [delete_from_list [all_inputs] [list $clock_port $reset_port]]

# Neighbour timing
# The blocks on both sides of every port sit on the same clock tree as this
# block, with about 170 ps of latency at the fast corner. A neighbour
# launches 170 ps after the source edge, and its flop has a clock-to-output
# delay of about 30 ps, so no input changes earlier than 200 ps. A neighbour
# also captures 170 ps late and needs about 20 ps of hold (at most 18 ps for
# the positive-edge flops of the fast library at slews up to 40 ps), so no
# output may change earlier than 190 ps after the source edge. You must keep
# the tree latency of the neighbours within these figures, or give them here.

# Input delays
# The release of rst_ni comes from a flop on the same tree, so its recovery
# and removal are timed against the same figures as the data inputs.
set_input_delay -max $input_delay_max -clock clk_i $data_inputs
set_input_delay -min $input_delay_min -clock clk_i $data_inputs
set_input_delay -max $input_delay_max -clock clk_i $reset_port
set_input_delay -min $input_delay_min -clock clk_i $reset_port

# Output delays
set_output_delay -max $output_delay_max -clock clk_i [all_outputs]
set_output_delay -min $output_delay_min -clock clk_i [all_outputs]

# Drive and load at the block edge
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $reset_port
set_load 3.0 [all_outputs]
